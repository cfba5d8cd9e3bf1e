// Power control register window 0x07000 (doc/registers.rst, "Power control").
//
// Function: PWR_CTRL (write 1 to bit 0 clears the counters), PWR_STATUS (state, draining, deny
// reason, live drain terms; accepted and denied sticky W1C bits), PWR_DRAIN_LIMIT,
// PWR_DRAIN_CYCLES, PWR_CG_EN, the 48-bit PWR_CYCLES and per-lane PWR_GATED[l] counters (read
// LO then HI: a LO read stores the HI half in that pair's holding register), PWR_QSTOP[w]
// (W1C; set for each channel running or starting when park_stop_i pulses). Unmapped offsets,
// lanes beyond the configuration, writes to RO registers and partial strobes answer error.
// Latency: reg_rsp_valid_o one cycle after reg_req_valid_i; a counter counts a cycle one cycle
// after it. Handshakes: reg_req_valid_i a pulse, one access outstanding; events pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_pwr_regs #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,  // register access
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,  // register answer
  localparam int unsigned NumLanes = Cfg.num_lanes,
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumUnits = acg_pwr_pkg::CgLane0 + Cfg.num_lanes
) (
  input  logic                                                   clk_i,            // core clock
  input  logic                                                   rst_ni,           // core reset
  // Register window
  input  logic                                                   reg_req_valid_i,  // pulse
  input  reg_req_t                                               reg_req_i,
  output logic                                                   reg_rsp_valid_o,  // pulse
  output reg_rsp_t                                               reg_rsp_o,
  // Control
  output logic                      [        31:0]               drain_limit_o,    // limit
  output logic                      [NumUnits-1:0]               cg_allow_o,       // PWR_CG_EN
  // Status
  input  acg_pwr_pkg::pwr_state_e                                state_i,          // device state
  input  logic                                                   drain_i,          // draining
  input  acg_pwr_pkg::deny_reason_e                              deny_reason_i,    // last deny
  input  logic                      [        31:0]               drain_cycles_i,   // last drain
  input  logic                      [         5:0]               terms_i,          // live terms
  input  logic                                                   evt_accept_i,     // pulse
  input  logic                                                   evt_deny_i,       // pulse
  input  logic                      [NumUnits-1:0]               gated_i,          // gated cycle
  input  logic                                                   park_stop_i,      // pulse
  input  acg_pkg::chan_state_e      [NumLanes-1:0][NumLocal-1:0] chan_state_i      // states
);

  import acg_pkg::*;
  import acg_pwr_pkg::*;

  localparam int unsigned NumChannels = Cfg.num_channels;
  localparam int unsigned NumQstopWords = (NumChannels + 31) / 32;
  localparam int unsigned NumCounters = 1 + NumLanes;  // PWR_CYCLES, then PWR_GATED[l]
  localparam int unsigned CountWidth = 48;
  localparam int unsigned HiWidth = CountWidth - 32;
  localparam int unsigned RegOffWidth = 12;
  localparam int unsigned NumBandBits = 2;  // PWR_CG_EN bits reserved for bands

  // Register offsets.
  localparam logic [RegOffWidth-1:0] OffCtrl = 12'h000;
  localparam logic [RegOffWidth-1:0] OffStatus = 12'h004;
  localparam logic [RegOffWidth-1:0] OffLimit = 12'h008;
  localparam logic [RegOffWidth-1:0] OffCycles = 12'h00C;
  localparam logic [RegOffWidth-1:0] OffCgEn = 12'h010;
  localparam logic [RegOffWidth-1:0] OffCountLo = 12'h020;  // PWR_CYCLES
  localparam logic [RegOffWidth-1:0] OffGated = 12'h040;  // PWR_GATED[l] at + 8 l
  localparam logic [RegOffWidth-1:0] OffQstop = 12'h100;  // PWR_QSTOP[w] at + 4 w

  // PWR_STATUS fields.
  localparam int unsigned StState = 0;  // [2:0]
  localparam int unsigned StDraining = 3;
  localparam int unsigned StReason = 4;  // [5:4]
  localparam int unsigned StTerms = 8;  // [13:8]
  localparam int unsigned StAccepted = 16;
  localparam int unsigned StDenied = 17;

  localparam logic [31:0] DrainLimitReset = 32'h0009_C000;

  typedef logic [CountWidth-1:0] count_t;

  logic     [     RegOffWidth-1:0]              off;
  logic                                         acc_write;
  logic                                         full_strobe;
  logic                                         ctrl_write;
  logic                                         clear;
  logic                                         status_write;
  logic                                         limit_write;
  logic                                         cg_write;
  logic     [   NumQstopWords-1:0]              qstop_write;
  logic     [     NumCounters-1:0]              lo_read;
  logic     [     NumCounters-1:0]              hi_hit;
  logic     [     NumCounters-1:0]              lo_hit;
  logic     [   NumQstopWords-1:0]              qstop_hit;
  logic                                         mapped;
  logic                                         read_only;
  logic     [                31:0]              rdata;
  logic     [        NumUnits-1:0]              cg_mask;
  logic     [        NumUnits-1:0]              cg_allow_q;
  logic     [                31:0]              limit_q;
  logic                                         accepted_q;
  logic                                         denied_q;
  logic     [     NumCounters-1:0]              count_evt;
  count_t   [     NumCounters-1:0]              count_q;
  logic     [     NumCounters-1:0][HiWidth-1:0] hi_hold_q;
  logic     [NumQstopWords*32-1:0]              qstop_q;
  logic     [NumQstopWords*32-1:0]              qstop_set;
  logic                                         rsp_valid_q;
  reg_rsp_t                                     rsp_d;
  reg_rsp_t                                     rsp_q;

  // PWR_CG_EN bits that exist in this configuration.
  always_comb begin : cg_bits
    cg_mask = '0;
    for (int unsigned b = 0; b < Cfg.num_bands; b++) begin
      cg_mask[CgBand0+b] = 1'b1;
    end
    cg_mask[CgAcq]  = 1'b1;
    cg_mask[CgLoop] = 1'b1;
    cg_mask[CgDma]  = 1'b1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      cg_mask[CgLane0+l] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  always_comb begin : decode
    off         = reg_req_i.addr[RegOffWidth-1:0];
    acc_write   = reg_req_valid_i && reg_req_i.write;
    full_strobe = (reg_req_i.wstrb == 4'hF);
    for (int unsigned c = 0; c < NumCounters; c++) begin
      lo_hit[c] = (c == 0) ? (off == OffCountLo) : (off == OffGated + RegOffWidth'(8 * (c - 1)));
      hi_hit[c] = (c == 0) ? (off == OffCountLo + 12'h4)
                           : (off == OffGated + RegOffWidth'(8 * (c - 1) + 4));
    end
    for (int unsigned w = 0; w < NumQstopWords; w++) begin
      qstop_hit[w] = (off == OffQstop + RegOffWidth'(4 * w));
    end
    mapped = (off == OffCtrl) || (off == OffStatus) || (off == OffLimit) || (off == OffCycles)
          || (off == OffCgEn) || (|lo_hit) || (|hi_hit) || (|qstop_hit);
    read_only = (off == OffCycles) || (|lo_hit) || (|hi_hit);
  end

  always_comb begin : write_strobes
    ctrl_write   = acc_write && full_strobe && (off == OffCtrl);
    status_write = acc_write && full_strobe && (off == OffStatus);
    limit_write  = acc_write && full_strobe && (off == OffLimit);
    cg_write     = acc_write && full_strobe && (off == OffCgEn);
    for (int unsigned w = 0; w < NumQstopWords; w++) begin
      qstop_write[w] = acc_write && full_strobe && qstop_hit[w];
    end
    for (int unsigned c = 0; c < NumCounters; c++) begin
      lo_read[c] = reg_req_valid_i && !reg_req_i.write && lo_hit[c];
    end
    clear = ctrl_write && reg_req_i.wdata[0];
  end

  // ---------------------------------------------------------------------------------------------
  // Control and status registers
  // ---------------------------------------------------------------------------------------------
  `ACG_FFL(limit_q, reg_req_i.wdata, limit_write, DrainLimitReset, clk_i, rst_ni)
  `ACG_FFL(cg_allow_q, reg_req_i.wdata[NumUnits-1:0] & cg_mask, cg_write, '0, clk_i, rst_ni)
  // Sticky events: an event and a clear in the same cycle leave the bit set.
  `ACG_FF(accepted_q,
          evt_accept_i || (accepted_q && !(status_write && reg_req_i.wdata[StAccepted])), 1'b0,
          clk_i, rst_ni)
  `ACG_FF(denied_q, evt_deny_i || (denied_q && !(status_write && reg_req_i.wdata[StDenied])), 1'b0,
          clk_i, rst_ni)

  // Stop causes: channel k NL + l stopped by an accepted quiesce.
  always_comb begin : qstop_next
    qstop_set = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      for (int unsigned k = 0; k < NumLocal; k++) begin
        qstop_set[k*NumLanes+l] = park_stop_i
                               && ((chan_state_i[l][k] == ChanRunning)
                                || (chan_state_i[l][k] == ChanStarting));
      end
    end
  end

  for (genvar w = 0; w < NumQstopWords; w++) begin : gen_qstop
    logic [31:0] word_d;
    assign word_d = qstop_set[32*w+:32]
                  | (qstop_q[32*w+:32] & ~(qstop_write[w] ? reg_req_i.wdata : 32'h0));
    `ACG_FF(qstop_q[32*w+:32], word_d, '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Counters: PWR_CYCLES and the gated cycles of each lane, 48 bits (they do not wrap in
  // practice: 2^48 cycles are 8 days at 409.2 MHz)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : count_events
    count_evt[0] = 1'b1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      count_evt[1+l] = gated_i[CgLane0+l];
    end
  end

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    logic   evt_q;
    count_t count_d;

    // The event is registered first so that the adder starts from flops.
    `ACG_FF(evt_q, count_evt[c], 1'b0, clk_i, rst_ni)

    always_comb begin : counter_next
      count_d = count_q[c];
      if (clear) begin
        count_d = '0;
      end else if (evt_q) begin
        count_d = count_q[c] + 1'b1;
      end
    end

    `ACG_FF(count_q[c], count_d, '0, clk_i, rst_ni)
    `ACG_FFL(hi_hold_q[c], count_q[c][CountWidth-1:32], lo_read[c], '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and answer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_data
    rdata = '0;
    if (off == OffStatus) begin
      rdata[StState+:3]  = (state_i == PwrStopBand) ? 3'd3 : 3'(state_i);
      rdata[StDraining]  = drain_i;
      rdata[StReason+:2] = deny_reason_i;
      rdata[StTerms+:6]  = terms_i;
      rdata[StAccepted]  = accepted_q;
      rdata[StDenied]    = denied_q;
    end else if (off == OffLimit) begin
      rdata = limit_q;
    end else if (off == OffCycles) begin
      rdata = drain_cycles_i;
    end else if (off == OffCgEn) begin
      rdata = 32'(cg_allow_q);
    end
    for (int unsigned c = 0; c < NumCounters; c++) begin
      if (lo_hit[c]) begin
        rdata = count_q[c][31:0];
      end
      if (hi_hit[c]) begin
        rdata = 32'(hi_hold_q[c]);
      end
    end
    for (int unsigned w = 0; w < NumQstopWords; w++) begin
      if (qstop_hit[w]) begin
        rdata = qstop_q[32*w+:32];
      end
    end
  end

  always_comb begin : answer
    rsp_d       = '0;
    rsp_d.error = !mapped || (reg_req_i.write && (!full_strobe || read_only));
    rsp_d.rdata = (reg_req_i.write || rsp_d.error) ? '0 : rdata;
  end

  `ACG_FF(rsp_valid_q, reg_req_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFL(rsp_q, rsp_d, reg_req_valid_i, '0, clk_i, rst_ni)

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;
  assign drain_limit_o   = limit_q;
  assign cg_allow_o      = cg_allow_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_bands, Cfg.num_bands <= NumBandBits)
  `ACG_ASSERT_INIT(check_lanes, NumLanes <= 24)
  `ACG_ASSERT_INIT(check_rsp_width, $bits(reg_rsp_t) == 33)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_known, !$isunknown(reg_req_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(events_known, !$isunknown({evt_accept_i, evt_deny_i, park_stop_i, gated_i}), clk_i,
              rst_ni)
  // One access outstanding: no request in the cycle its predecessor is answered (assumed).
  `ACG_ASSUME(one_outstanding, reg_req_valid_i |-> !rsp_valid_q, clk_i, rst_ni)
  `ACG_ASSERT(answer_one_cycle, reg_req_valid_i |=> reg_rsp_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(answer_owed, reg_rsp_valid_o |-> $past(reg_req_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(cg_allow_exists, (cg_allow_q & ~cg_mask) == '0, clk_i, rst_ni)
  for (genvar c = 0; c < NumCounters; c++) begin : gen_check_counter
    `ACG_ASSERT(counter_monotonic, !$past(clear) |-> count_q[c] >= $past(count_q[c]), clk_i, rst_ni)
  end
  `ACG_COVER(cover_qstop, park_stop_i && (qstop_set != '0), clk_i, rst_ni)
`endif

endmodule
