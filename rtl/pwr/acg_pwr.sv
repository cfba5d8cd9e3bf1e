// Power control: Q-Channel device with the draining quiesce, bus-clock wake, clock-gate enables
// and the register window 0x07000 (doc/units/pwr.rst).
//
// Function: acg_qch answers the Q-Channel and sequences the drain from the drained terms of
// the units (acquisition, parked lanes, lock unit, loop engine, register file, then the DMA's
// flush), the stop steps (park_stop_o, band_stop_o) and the deny on the limit or a blocking
// reason; acg_pwr_wake raises QACTIVE from the bus clock when an AXI4-Lite access arrives
// while quiesced; acg_pwr_cg computes the clock-gate enables; acg_pwr_regs decodes the window.
// qactive_o = core-clock QACTIVE flop OR bus-clock wake flop (QACTIVE is asynchronous).
// Latency: the Q-Channel answers of acg_qch; a register access is answered one cycle after its
// request. Handshakes: Q-Channel four-phase; register window pulses; stop steps pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_pwr #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,  // register access
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,  // register answer
  localparam int unsigned NumLanes = Cfg.num_lanes,
  localparam int unsigned NumBands = Cfg.num_bands,
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumUnits = acg_pwr_pkg::CgLane0 + Cfg.num_lanes
) (
  input  logic                                              clk_i,                // core clock
  input  logic                                              rst_ni,               // core reset
  input  logic                                              clk_bus_i,            // bus clock
  input  logic                                              rst_bus_ni,           // bus reset
  input  logic                                              test_mode_i,          // scan
  // Q-Channel pins
  input  logic                                              qreq_ni,
  output logic                                              qaccept_no,
  output logic                                              qdeny_o,
  output logic                                              qactive_o,
  // AXI4-Lite address valids at the pins (bus clock)
  input  logic                                              axil_aw_valid_i,
  input  logic                                              axil_ar_valid_i,
  // Drain control
  output logic                                              drain_o,              // level
  output logic                                              quiesced_o,           // level
  output logic                                              refuse_work_o,        // level
  output logic                                              dma_drain_o,          // level
  output logic                                              park_stop_o,          // pulse
  output logic                                              band_stop_o,          // pulse
  // Drain terms and status
  input  logic                                              work_refused_i,       // pulse
  input  logic                                              regs_idle_i,
  input  logic                                              block_idle_i,         // registered
  input  logic                                              acq_idle_i,
  input  logic                                              snap_idle_i,
  input  logic                                              lock_idle_i,
  input  logic                                              loop_idle_i,
  input  logic                                              parked_i,             // registered
  input  logic                                              dma_drained_i,
  input  logic                 [         1:0]               dma_drain_blocked_i,
  input  acg_pkg::chan_state_e [NumLanes-1:0][NumLocal-1:0] chan_state_i,
  input  logic                 [NumBands-1:0]               band_running_i,
  // Clock gates
  input  logic                 [NumUnits-1:0]               cg_act_i,             // activity
  input  logic                 [NumUnits-1:0]               cg_pulse_i,           // pulses
  output logic                 [NumUnits-1:0]               cg_en_o,              // enables
  // Register window 0x07000
  input  logic                                              reg_req_valid_i,      // pulse
  input  reg_req_t                                          reg_req_i,
  output logic                                              reg_rsp_valid_o,      // pulse
  output reg_rsp_t                                          reg_rsp_o
);

  import acg_pkg::*;
  import acg_pwr_pkg::*;

  // DMA blocking reasons (drain_blocked_o of acg_dma).
  localparam int unsigned BlockedError = 0;
  localparam int unsigned BlockedFull = 1;

  pwr_state_e                  state;
  deny_reason_e                blocked_reason;
  deny_reason_e                deny_reason;
  logic                        drained;
  logic                        chan_active;
  logic                        qactive_core;
  logic                        wake_bus;
  logic                        evt_accept;
  logic                        evt_deny;
  logic         [        31:0] drain_limit;
  logic         [        31:0] drain_cycles;
  logic         [         5:0] terms;
  logic         [NumUnits-1:0] cg_allow;
  logic         [NumUnits-1:0] cg_gated;

  // ---- Drain terms ---------------------------------------------------------------------------
  always_comb begin : drain_terms
    drained = acq_idle_i && snap_idle_i && parked_i && lock_idle_i && loop_idle_i && regs_idle_i;
    blocked_reason = DenyNone;
    if (dma_drain_blocked_i[BlockedError]) begin
      blocked_reason = DenyRingError;
    end else if (dma_drain_blocked_i[BlockedFull]) begin
      blocked_reason = DenyRingFull;
    end
    chan_active = 1'b0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned k = 0; k < NumLocal; k++) begin
        chan_active |= (chan_state_i[l][k] == ChanRunning) || (chan_state_i[l][k] == ChanStarting);
      end
    end
    terms = {
      snap_idle_i,
      (|dma_drain_blocked_i),
      dma_drained_i,
      lock_idle_i && loop_idle_i,
      parked_i,
      acq_idle_i
    };
  end

  // ---- Q-Channel device and drain sequence ---------------------------------------------------
  acg_qch u_qch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .qreq_ni        (qreq_ni),
    .qaccept_no     (qaccept_no),
    .qdeny_o        (qdeny_o),
    .qactive_o      (qactive_core),
    .idle_i         (block_idle_i && regs_idle_i),
    .wake_i         (work_refused_i),
    .drained_i      (drained),
    .dma_drained_i  (dma_drained_i),
    .drain_blocked_i(blocked_reason),
    .chan_active_i  (chan_active),
    .band_running_i (|band_running_i),
    .drain_limit_i  (drain_limit),
    .state_o        (state),
    .drain_o        (drain_o),
    .quiesced_o     (quiesced_o),
    .dma_drain_o    (dma_drain_o),
    .park_stop_o    (park_stop_o),
    .band_stop_o    (band_stop_o),
    .deny_reason_o  (deny_reason),
    .drain_cycles_o (drain_cycles),
    .evt_accept_o   (evt_accept),
    .evt_deny_o     (evt_deny)
  );

  assign refuse_work_o = drain_o || quiesced_o;

  // ---- Wake from the bus clock ---------------------------------------------------------------
  acg_pwr_wake u_wake (
    .clk_bus_i (clk_bus_i),
    .rst_bus_ni(rst_bus_ni),
    .quiesced_i(quiesced_o),
    .aw_valid_i(axil_aw_valid_i),
    .ar_valid_i(axil_ar_valid_i),
    .wake_o    (wake_bus)
  );

  // QACTIVE is asynchronous to the controller, which synchronizes it: the OR of two flops of
  // different clocks is glitch free apart from a crossing of the two, harmless for a hint.
  assign qactive_o = qactive_core || wake_bus;

  // ---- Clock-gate enables --------------------------------------------------------------------
  acg_pwr_cg #(
    .NumUnits(NumUnits),
    .DmaUnit (CgDma)
  ) u_cg (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(test_mode_i),
    .rst_bus_ni (rst_bus_ni),
    .allow_i    (cg_allow),
    .act_i      (cg_act_i),
    .pulse_i    (cg_pulse_i),
    .en_o       (cg_en_o),
    .gated_o    (cg_gated)
  );

  // ---- Register window -----------------------------------------------------------------------
  acg_pwr_regs #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .drain_limit_o  (drain_limit),
    .cg_allow_o     (cg_allow),
    .state_i        (state),
    .drain_i        (drain_o),
    .deny_reason_i  (deny_reason),
    .drain_cycles_i (drain_cycles),
    .terms_i        (terms),
    .evt_accept_i   (evt_accept),
    .evt_deny_i     (evt_deny),
    .gated_i        (cg_gated),
    .park_stop_i    (park_stop_o),
    .chan_state_i   (chan_state_i)
  );

  // ---- Parameter checks ----------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))

  // ---- Assertions ----------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(terms_known, !$isunknown({regs_idle_i, block_idle_i, acq_idle_i, snap_idle_i,
                                        lock_idle_i, loop_idle_i, parked_i, dma_drained_i,
                                        dma_drain_blocked_i, band_running_i}), clk_i, rst_ni)
  // While stopped nothing runs: no channel, no band, every drain term drained.
  `ACG_ASSERT(stopped_drained, quiesced_o |-> !chan_active && !(|band_running_i), clk_i, rst_ni)
  `ACG_ASSERT(work_refused_when_refusing, work_refused_i |-> $past(refuse_work_o), clk_i, rst_ni)
`endif

endmodule
