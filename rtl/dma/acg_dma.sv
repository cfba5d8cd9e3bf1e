// Results DMA: epoch-record assembly of the loop engine's epoch stream, the epoch, correlation-map
// and snapshot rings, the write issue, the AXI4 manager channels and the descriptor read path.
// Core clock: record assembly, rings, register window (with the read-channel error log), write
// issue, read client side. Bus clock: AXI4 channel engines. Crossings: burst commands and read
// requests core -> bus, write responses and read-burst errors bus -> core (acg_fifo_async);
// write beats and read beats (acg_fifo_async_ram, RAM storage). Bursts in flight:
// Cfg.dma_ring_bursts per ring, three times that in all. evt_error_o: one pulse per ring stop on
// a write error and per failing read burst, simultaneous ones in consecutive cycles.
// Reset: a bus reset resets the whole unit but the register window (the core side takes it
// through acg_rst_sync: the bursts in flight are lost with the interconnect). The window is on
// the core reset only, so an access acg_regs forwards is always answered (with error while the
// rings are in reset). A core reset alone resets the core side; the bus side finishes the
// bursts it has started, drops their responses and starts nothing new.
// Latency: a record's first beat reaches WDATA about 12 core cycles after it was taken when the
// bus is idle; RING_WR moves one core cycle after the last write response of the record leaves
// its crossing. Handshakes: valid/ready streams; register window and events one-cycle pulses.
// idle_o: nothing held, queued or in flight on either clock, no read or read error pending (the
// bus side's idle arrives 3 core cycles late, covered by the core side's burst and read counts).
// Quiesce drain: drain_i, drained_o (idle_o with no blocking condition in this or the previous
// cycle), drain_blocked_o (registered), evt_pending_o (unit page).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_dma #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type epoch_rec_in_t = logic,  // epoch output with loop and lock fields
  parameter type rec_beat_t = logic,  // record beat with end-of-record marker
  parameter type dma_rd_req_t = logic,  // read client request
  parameter type dma_rd_rsp_t = logic,  // read client beat
  parameter type reg_req_t = logic,  // register access
  parameter type reg_rsp_t = logic,  // register answer
  parameter type axi_req_t = logic,  // AXI4 manager request
  parameter type axi_rsp_t = logic,  // AXI4 manager response
  localparam int unsigned NR = acg_dma_pkg::NumRings
) (
  // Clocks and resets
  input  logic                   clk_core_i,         // core clock
  input  logic                   rst_core_ni,        // core reset (synchronized)
  input  logic                   clk_bus_i,          // bus clock
  input  logic                   rst_bus_ni,         // bus reset (synchronized)
  // Epoch stream of the tracking-loop engine (core clock)
  input  logic                   epoch_valid_i,      // a record is offered
  output logic                   epoch_ready_o,      // taken (kept or dropped)
  input  epoch_rec_in_t          epoch_i,            // the record
  // Correlation-map ring input (core clock)
  input  logic                   map_valid_i,        // a record beat
  output logic                   map_ready_o,
  input  rec_beat_t              map_i,
  // Snapshot ring input (core clock)
  input  logic                   snap_valid_i,       // a record beat
  output logic                   snap_ready_o,
  input  rec_beat_t              snap_i,
  // Read client: descriptor fetch (core clock)
  input  logic                   rd_req_valid_i,     // a read request
  output logic                   rd_req_ready_o,
  input  dma_rd_req_t            rd_req_i,
  output logic                   rd_rsp_valid_o,     // a read beat
  input  logic                   rd_rsp_ready_i,
  output dma_rd_rsp_t            rd_rsp_o,
  // Ring register window (core clock)
  input  logic                   reg_req_valid_i,    // access (pulse)
  input  reg_req_t               reg_req_i,
  output logic                   reg_rsp_valid_o,    // answer (pulse)
  output reg_rsp_t               reg_rsp_o,
  // AXI4 manager (bus clock)
  output axi_req_t               axi_req_o,
  input  axi_rsp_t               axi_rsp_i,
  // Events and status (core clock)
  output logic          [NR-1:0] evt_ring_o,         // coalesced threshold per ring
  output logic                   evt_error_o,        // a ring stopped on an AXI error
  output logic                   idle_o,             // nothing queued or in flight
  // Quiesce drain (core clock)
  input  logic                   drain_i,            // level: flush, events for pending
  output logic                   drained_o,          // nothing held or in flight, every B back
  output logic          [   1:0] drain_blocked_o,    // [0] ring error-stopped, [1] ring full
  output logic                   evt_pending_o,      // a ring's threshold event is pending
  // Test
  input  logic                   test_mode_i = 1'b0  // scan: crossing handshakes bypassed
);

  import acg_pkg::*;
  import acg_dma_pkg::*;

  localparam int unsigned EpochSlotBeats = epoch_slot_beats(Cfg.num_fingers);
  localparam int unsigned MapSlotBeats = map_slot_beats(Cfg.gc_sections, Cfg.gc_taps);
  localparam int unsigned EpochFreeWidth = $clog2(EpochQueueBeats + 1);
  localparam int unsigned RdCountWidth = $clog2(RdReqsMax + 1);
  // Error events waiting to be given out: at most NR + 1 arrive per cycle, one leaves.
  localparam int unsigned ErrCountWidth = 3;
  localparam int unsigned RingBursts = Cfg.dma_ring_bursts;
  localparam int unsigned WrBursts = NR * RingBursts;

  // Resets: each domain's own reset and the other domain's, released synchronously
  logic                               core_rst_n;
  logic                               bus_rst_n;
  logic                               bus_rst_sync_n;
  logic                               core_rst_sync_n;
  logic                               rings_run;  // ring side out of reset (synchronized level)
  // Record assembly and ring inputs
  logic                               rec_valid;
  logic                               rec_ready;
  rec_beat_t                          rec_beat;
  logic                               rec_drop;
  logic                               rec_kept;
  logic          [            NR-1:0] ring_slot_room;
  logic          [            NR-1:0] ring_stopped;
  logic          [            NR-1:0] ring_pending;  // a threshold event pending
  logic          [            NR-1:0] ring_offered;  // a record offered at the ring input
  logic          [               1:0] drain_blocked_d;
  logic          [               1:0] drain_blocked_q;
  logic                               rec_idle;
  logic          [            NR-1:0] ring_open;
  logic          [EpochFreeWidth-1:0] epoch_queue_free;
  // Ring registers
  logic          [            NR-1:0] ring_wr_valid;
  ring_reg_wr_t                       ring_wr;
  ring_rdata_t   [            NR-1:0] ring_rdata;
  // Write issue
  logic          [            NR-1:0] burst_req;
  ring_burst_t   [            NR-1:0] burst;
  logic          [            NR-1:0] burst_gnt;
  logic          [            NR-1:0] beat_valid;
  logic          [            NR-1:0] beat_ready;
  beat_data_t    [            NR-1:0] beat_data;
  logic          [            NR-1:0] ring_b_valid;
  logic          [               1:0] ring_b_resp;
  logic          [            NR-1:0] ring_error;
  logic          [            NR-1:0] ring_idle;
  logic                               issue_idle;
  // Crossings, core side
  logic                               aw_src_valid;
  logic                               aw_src_ready;
  aw_cmd_t                            aw_src;
  logic                               w_src_valid;
  logic                               w_src_ready;
  w_beat_t                            w_src;
  logic                               b_dst_valid;
  b_rsp_t                             b_dst;
  // Crossings, bus side
  logic                               aw_dst_valid;
  logic                               aw_dst_ready;
  aw_cmd_t                            aw_dst;
  logic                               w_dst_valid;
  logic                               w_dst_ready;
  w_beat_t                            w_dst;
  logic                               b_src_valid;
  logic                               b_src_ready;
  b_rsp_t                             b_src;
  logic                               ar_dst_valid;
  logic                               ar_dst_ready;
  dma_rd_req_t                        ar_dst;
  logic                               r_src_valid;
  logic                               r_src_ready;
  dma_rd_rsp_t                        r_src;
  logic                               rd_err_src_valid;
  logic                               rd_err_src_ready;
  rd_err_t                            rd_err_src;
  // Read-channel error log
  logic                               rd_err_valid;
  rd_err_t                            rd_err;
  logic                               rd_err_clear;
  rd_err_rdata_t                      rd_err_rdata;
  logic                               rd_err_evt;
  logic          [ ErrCountWidth-1:0] err_new;  // error events arriving this cycle
  logic          [ ErrCountWidth-1:0] err_pending_d;
  logic          [ ErrCountWidth-1:0] err_pending_q;  // error events not yet given out
  // AXI4 halves
  axi_req_t                           axi_wr_req;
  axi_req_t                           axi_rd_req;
  // Bus-side idle: each engine's, registered on the bus clock, then synchronized
  logic                               wr_engine_idle;
  logic                               rd_engine_idle;
  logic                               bus_idle_q;
  logic                               bus_idle_sync;
  // Read requests outstanding at the core side
  logic          [  RdCountWidth-1:0] rd_count_d;
  logic          [  RdCountWidth-1:0] rd_count_q;
  logic                               rd_req_hs;
  logic                               rd_done;

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------
  acg_rst_sync u_bus_rst_sync (
    .clk_i      (clk_core_i),
    .rst_ni     (rst_bus_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (bus_rst_sync_n)
  );

  acg_rst_sync u_core_rst_sync (
    .clk_i      (clk_bus_i),
    .rst_ni     (rst_core_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (core_rst_sync_n)
  );

  assign core_rst_n = rst_core_ni && bus_rst_sync_n;
  assign bus_rst_n  = rst_bus_ni;

  // The register window, on the core reset only, sees the bus-caused reset of the rings as a
  // level: bus_rst_sync_n asserts asynchronously, so it is synchronized again before use.
  acg_sync #(
    .Width     (1),
    .Stages    (2),
    .ResetValue(1'b0)
  ) u_rings_run_sync (
    .clk_i (clk_core_i),
    .rst_ni(rst_core_ni),
    .d_i   (bus_rst_sync_n),
    .q_o   (rings_run)
  );

  // ---------------------------------------------------------------------------------------------
  // Epoch-record assembly
  // ---------------------------------------------------------------------------------------------
  acg_dma_rec_epoch #(
    .Cfg           (Cfg),
    .epoch_rec_in_t(epoch_rec_in_t),
    .rec_beat_t    (rec_beat_t),
    .QueueBeats    (EpochQueueBeats)
  ) u_rec_epoch (
    .clk_i        (clk_core_i),
    .rst_ni       (core_rst_n),
    .epoch_valid_i(epoch_valid_i),
    .epoch_ready_o(epoch_ready_o),
    .epoch_i      (epoch_i),
    .ring_open_i  (ring_open[RingEpoch]),
    .queue_free_i (epoch_queue_free),
    .slot_room_i  (ring_slot_room[RingEpoch]),
    .stopped_i    (ring_stopped[RingEpoch]),
    .beat_valid_o (rec_valid),
    .beat_ready_i (rec_ready),
    .beat_o       (rec_beat),
    .kept_o       (rec_kept),
    .drop_o       (rec_drop),
    .idle_o       (rec_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Ring register window
  // ---------------------------------------------------------------------------------------------
  acg_dma_regs #(
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t),
    .NumRings (NR)
  ) u_regs (
    .clk_i          (clk_core_i),
    .rst_ni         (rst_core_ni),
    .rings_run_i    (rings_run),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .ring_wr_valid_o(ring_wr_valid),
    .ring_wr_o      (ring_wr),
    .ring_rdata_i   (ring_rdata),
    .rd_err_clear_o (rd_err_clear),
    .rd_err_rdata_i (rd_err_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Rings: epoch records fill their slots; maps and snapshots may be shorter than a slot
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NR; r++) begin : gen_ring
    localparam int unsigned SlotBeats = (r == RingEpoch) ? EpochSlotBeats
                                      : (r == RingCorrMap) ? MapSlotBeats : SnapSlotBeats;
    localparam int unsigned QueueBeats = (r == RingEpoch) ? EpochQueueBeats
                                       : (r == RingCorrMap) ? MapQueueBeats : SnapQueueBeats;
    localparam int unsigned QFreeWidth = $clog2(QueueBeats + 1);

    logic      [QFreeWidth-1:0] queue_free;
    // Record input of this ring (one signal per ring, so that no vector couples two rings)
    logic                       in_valid;
    logic                       in_ready;
    rec_beat_t                  in_beat;
    logic                       in_drop;
    logic                       in_kept;

    if (r == RingEpoch) begin : gen_in_epoch
      assign in_valid  = rec_valid;
      assign in_beat   = rec_beat;
      assign in_drop   = rec_drop;
      assign in_kept   = rec_kept;
      assign rec_ready = in_ready;
    end else if (r == RingCorrMap) begin : gen_in_map
      assign in_valid    = map_valid_i;
      assign in_beat     = map_i;
      assign in_drop     = 1'b0;
      assign in_kept     = 1'b0;
      assign map_ready_o = in_ready;
    end else begin : gen_in_snap
      assign in_valid     = snap_valid_i;
      assign in_beat      = snap_i;
      assign in_drop      = 1'b0;
      assign in_kept      = 1'b0;
      assign snap_ready_o = in_ready;
    end

    acg_dma_ring #(
      .SlotBeats   (SlotBeats),
      .QueueBeats  (QueueBeats),
      .FixedRecords(r == RingEpoch),
      .BurstsMax   (RingBursts),
      .rec_beat_t  (rec_beat_t)
    ) u_ring (
      .clk_i          (clk_core_i),
      .rst_ni         (core_rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_beat_i      (in_beat),
      .open_o         (ring_open[r]),
      .queue_free_o   (queue_free),
      .drop_i         (in_drop),
      .kept_i         (in_kept),
      .slot_room_o    (ring_slot_room[r]),
      .stopped_o      (ring_stopped[r]),
      .drain_i        (drain_i),
      .pending_o      (ring_pending[r]),
      .reg_wr_valid_i (ring_wr_valid[r]),
      .reg_wr_i       (ring_wr),
      .rdata_o        (ring_rdata[r]),
      .burst_req_o    (burst_req[r]),
      .burst_o        (burst[r]),
      .burst_gnt_i    (burst_gnt[r]),
      .beat_valid_o   (beat_valid[r]),
      .beat_ready_i   (beat_ready[r]),
      .beat_data_o    (beat_data[r]),
      .b_valid_i      (ring_b_valid[r]),
      .b_resp_i       (ring_b_resp),
      .evt_threshold_o(evt_ring_o[r]),
      .evt_error_o    (ring_error[r]),
      .idle_o         (ring_idle[r])
    );

    if (r == RingEpoch) begin : gen_epoch_free
      assign epoch_queue_free = queue_free;
    end else begin : gen_free_unused
      logic unused_queue_free;
      assign unused_queue_free = ^queue_free;
    end
  end

  // Error events: ring stops and a read error may reach the core side in the same cycle, and
  // each is an event of its own (one per stopped run, one per failing read burst). They are
  // counted and given out one per cycle; a lone event leaves in the cycle it arrives.
  always_comb begin : error_events
    err_new = ErrCountWidth'(rd_err_evt);
    for (int unsigned r = 0; r < NR; r++) begin
      err_new = err_new + ErrCountWidth'(ring_error[r]);
    end
    evt_error_o   = (err_pending_q != '0) || (err_new != '0);
    err_pending_d = err_pending_q + err_new - ErrCountWidth'(evt_error_o);
  end

  `ACG_FF(err_pending_q, err_pending_d, '0, clk_core_i, core_rst_n)

  // Only the epoch input uses its ring's slot-room and stopped flags for its records (the other
  // rings count their drops themselves); the quiesce drain reads every ring's.
  // A drain cannot complete while a ring is stopped on an error (its records are never
  // written) or while a running ring has no free slot for a record waiting at its input.
  assign ring_offered = {snap_valid_i, map_valid_i, epoch_valid_i};

  always_comb begin : drain_blocking
    drain_blocked_d[0] = |ring_stopped;
    drain_blocked_d[1] = |(ring_open & ~ring_slot_room & ring_offered);
  end

  `ACG_FF(drain_blocked_q, drain_blocked_d, '0, clk_core_i, core_rst_n)

  assign drain_blocked_o = drain_blocked_q;
  // Records exposed and not yet covered by a threshold event: the coalescing timer runs even
  // while the unit is idle, so its clock gate must stay open.
  assign evt_pending_o   = |ring_pending;

  // ---------------------------------------------------------------------------------------------
  // Write issue and the write crossings
  // ---------------------------------------------------------------------------------------------
  acg_dma_wr_issue #(
    .NumRings (NR),
    .BurstsMax(WrBursts)
  ) u_wr_issue (
    .clk_i       (clk_core_i),
    .rst_ni      (core_rst_n),
    .req_i       (burst_req),
    .burst_i     (burst),
    .gnt_o       (burst_gnt),
    .beat_valid_i(beat_valid),
    .beat_ready_o(beat_ready),
    .beat_data_i (beat_data),
    .b_valid_o   (ring_b_valid),
    .b_resp_o    (ring_b_resp),
    .aw_valid_o  (aw_src_valid),
    .aw_ready_i  (aw_src_ready),
    .aw_o        (aw_src),
    .w_valid_o   (w_src_valid),
    .w_ready_i   (w_src_ready),
    .w_o         (w_src),
    .b_valid_i   (b_dst_valid),
    .b_i         (b_dst),
    .idle_o      (issue_idle)
  );

  acg_fifo_async #(
    .data_t(aw_cmd_t),
    .Depth (AwCdcDepth)
  ) u_aw_cdc (
    .src_clk_i  (clk_core_i),
    .src_rst_ni (core_rst_n),
    .src_valid_i(aw_src_valid),
    .src_ready_o(aw_src_ready),
    .src_data_i (aw_src),
    .dst_clk_i  (clk_bus_i),
    .dst_rst_ni (bus_rst_n),
    .dst_valid_o(aw_dst_valid),
    .dst_ready_i(aw_dst_ready),
    .dst_data_o (aw_dst),
    .test_mode_i(test_mode_i)
  );

  acg_fifo_async_ram #(
    .data_t(w_beat_t),
    .Depth (WCdcDepth)
  ) u_w_cdc (
    .src_clk_i  (clk_core_i),
    .src_rst_ni (core_rst_n),
    .src_valid_i(w_src_valid),
    .src_ready_o(w_src_ready),
    .src_data_i (w_src),
    .dst_clk_i  (clk_bus_i),
    .dst_rst_ni (bus_rst_n),
    .dst_valid_o(w_dst_valid),
    .dst_ready_i(w_dst_ready),
    .dst_data_o (w_dst),
    .test_mode_i(test_mode_i)
  );

  acg_fifo_async #(
    .data_t(b_rsp_t),
    .Depth (BCdcDepth)
  ) u_b_cdc (
    .src_clk_i  (clk_bus_i),
    .src_rst_ni (bus_rst_n),
    .src_valid_i(b_src_valid),
    .src_ready_o(b_src_ready),
    .src_data_i (b_src),
    .dst_clk_i  (clk_core_i),
    .dst_rst_ni (core_rst_n),
    .dst_valid_o(b_dst_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (b_dst),
    .test_mode_i(test_mode_i)
  );

  acg_dma_axi_wr #(
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t),
    .BufBeats (WBufBeats),
    .BurstsMax(WrBursts)
  ) u_axi_wr (
    .clk_i      (clk_bus_i),
    .rst_ni     (bus_rst_n),
    .core_rst_ni(core_rst_sync_n),
    .aw_valid_i (aw_dst_valid),
    .aw_ready_o (aw_dst_ready),
    .aw_i       (aw_dst),
    .w_valid_i  (w_dst_valid),
    .w_ready_o  (w_dst_ready),
    .w_i        (w_dst),
    .b_valid_o  (b_src_valid),
    .b_ready_i  (b_src_ready),
    .b_o        (b_src),
    .axi_req_o  (axi_wr_req),
    .axi_rsp_i  (axi_rsp_i),
    .idle_o     (wr_engine_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Read path: requests to the bus, beats back to the client
  // ---------------------------------------------------------------------------------------------
  acg_fifo_async #(
    .data_t(dma_rd_req_t),
    .Depth (ArCdcDepth)
  ) u_ar_cdc (
    .src_clk_i  (clk_core_i),
    .src_rst_ni (core_rst_n),
    .src_valid_i(rd_req_valid_i),
    .src_ready_o(rd_req_ready_o),
    .src_data_i (rd_req_i),
    .dst_clk_i  (clk_bus_i),
    .dst_rst_ni (bus_rst_n),
    .dst_valid_o(ar_dst_valid),
    .dst_ready_i(ar_dst_ready),
    .dst_data_o (ar_dst),
    .test_mode_i(test_mode_i)
  );

  acg_dma_axi_rd #(
    .axi_req_t   (axi_req_t),
    .axi_rsp_t   (axi_rsp_t),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t),
    .BurstsMax   (RdBurstsMax)
  ) u_axi_rd (
    .clk_i      (clk_bus_i),
    .rst_ni     (bus_rst_n),
    .core_rst_ni(core_rst_sync_n),
    .req_valid_i(ar_dst_valid),
    .req_ready_o(ar_dst_ready),
    .req_i      (ar_dst),
    .rsp_valid_o(r_src_valid),
    .rsp_ready_i(r_src_ready),
    .rsp_o      (r_src),
    .err_valid_o(rd_err_src_valid),
    .err_ready_i(rd_err_src_ready),
    .err_o      (rd_err_src),
    .axi_req_o  (axi_rd_req),
    .axi_rsp_i  (axi_rsp_i),
    .idle_o     (rd_engine_idle)
  );

  acg_fifo_async_ram #(
    .data_t(dma_rd_rsp_t),
    .Depth (RCdcDepth)
  ) u_r_cdc (
    .src_clk_i  (clk_bus_i),
    .src_rst_ni (bus_rst_n),
    .src_valid_i(r_src_valid),
    .src_ready_o(r_src_ready),
    .src_data_i (r_src),
    .dst_clk_i  (clk_core_i),
    .dst_rst_ni (core_rst_n),
    .dst_valid_o(rd_rsp_valid_o),
    .dst_ready_i(rd_rsp_ready_i),
    .dst_data_o (rd_rsp_o),
    .test_mode_i(test_mode_i)
  );

  // Read-burst errors: to the core clock, logged in the register window and raised as an event
  // (never back-pressured at the core side).
  acg_fifo_async #(
    .data_t(rd_err_t),
    .Depth (RdErrCdcDepth)
  ) u_rd_err_cdc (
    .src_clk_i  (clk_bus_i),
    .src_rst_ni (bus_rst_n),
    .src_valid_i(rd_err_src_valid),
    .src_ready_o(rd_err_src_ready),
    .src_data_i (rd_err_src),
    .dst_clk_i  (clk_core_i),
    .dst_rst_ni (core_rst_n),
    .dst_valid_o(rd_err_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (rd_err),
    .test_mode_i(test_mode_i)
  );

  acg_dma_rd_err u_rd_err (
    .clk_i      (clk_core_i),
    .rst_ni     (core_rst_n),
    .err_valid_i(rd_err_valid),
    .err_i      (rd_err),
    .clear_i    (rd_err_clear),
    .rdata_o    (rd_err_rdata),
    .evt_error_o(rd_err_evt)
  );

  // The AXI4 request: the write engine's AW, W and B fields, the read engine's AR and R fields.
  always_comb begin : axi_merge
    axi_req_o          = axi_wr_req;
    axi_req_o.ar       = axi_rd_req.ar;
    axi_req_o.ar_valid = axi_rd_req.ar_valid;
    axi_req_o.r_ready  = axi_rd_req.r_ready;
  end

  // The read engine leaves its AW, W and B fields at zero.
  logic unused_axi_rd_req;
  assign unused_axi_rd_req = ^{axi_rd_req.aw, axi_rd_req.aw_valid, axi_rd_req.w,
                               axi_rd_req.w_valid, axi_rd_req.b_ready};

  // ---------------------------------------------------------------------------------------------
  // Idle: no record held or queued, no burst being sent or in flight, no read outstanding
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_count
    rd_req_hs  = rd_req_valid_i && rd_req_ready_o;
    rd_done    = rd_rsp_valid_o && rd_rsp_ready_i && rd_rsp_o.last;
    rd_count_d = rd_count_q + RdCountWidth'(rd_req_hs) - RdCountWidth'(rd_done);
  end

  `ACG_FF(rd_count_q, rd_count_d, '0, clk_core_i, core_rst_n)

  // The bus side is busy on its own only while it drains the bursts of a core reset; the flop
  // in front of the synchronizer keeps the crossing glitch-free.
  `ACG_FF(bus_idle_q, wr_engine_idle && rd_engine_idle, 1'b1, clk_bus_i, bus_rst_n)

  acg_sync #(
    .Width     (1),
    .Stages    (2),
    .ResetValue(1'b0)
  ) u_bus_idle_sync (
    .clk_i (clk_core_i),
    .rst_ni(core_rst_n),
    .d_i   (bus_idle_q),
    .q_o   (bus_idle_sync)
  );

  assign idle_o = rec_idle && (&ring_idle) && issue_idle && (rd_count_q == '0) && !rd_err_valid
                && bus_idle_sync;
  // Drained only with no blocking condition now or on drain_blocked_o: the blocking reasons are
  // registered, while an errored B stops its ring and empties the ring's burst tracker at the
  // same edge, so idle_o rises one cycle before drain_blocked_o does.
  assign drained_o = idle_o && (drain_blocked_d == '0) && (drain_blocked_q == '0);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(
    check_rings,
    (Cfg.num_rings == NR) && (RingEpoch == 0) && (RingCorrMap == 1) && (RingSnapshot == 2))
  `ACG_ASSERT_INIT(check_beat_width, $bits(rec_beat_t) == AxiDataWidth + 1)
  `ACG_ASSERT_INIT(check_rd_req_width, $bits(dma_rd_req_t) == AxiAddrWidth + 8)
  `ACG_ASSERT_INIT(check_rd_rsp_width, $bits(dma_rd_rsp_t) == AxiDataWidth + 3)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(rd_req_known, !$isunknown(rd_req_valid_i), clk_core_i, core_rst_n)
  `ACG_ASSUME(rd_req_held, rd_req_valid_i && !rd_req_ready_o |=> rd_req_valid_i, clk_core_i,
              core_rst_n)
  `ACG_ASSUME(rd_req_stable, rd_req_valid_i && !rd_req_ready_o |=> $stable(rd_req_i), clk_core_i,
              core_rst_n)
  `ACG_ASSERT(rd_rsp_held, rd_rsp_valid_o && !rd_rsp_ready_i |=> rd_rsp_valid_o, clk_core_i,
              core_rst_n)
  `ACG_ASSERT(rd_rsp_stable, rd_rsp_valid_o && !rd_rsp_ready_i |=> $stable(rd_rsp_o), clk_core_i,
              core_rst_n)
  // Read requests outstanding: no overflow, and every final beat answers a request.
  `ACG_ASSERT(rd_count_no_overflow, rd_req_hs |-> (32'(rd_count_q) < RdReqsMax) || rd_done,
              clk_core_i, core_rst_n)
  `ACG_ASSERT(rd_count_no_underflow, rd_done |-> (rd_count_q != '0), clk_core_i, core_rst_n)
  `ACG_ASSERT(map_valid_known, !$isunknown({map_valid_i, snap_valid_i}), clk_core_i, core_rst_n)
  `ACG_ASSERT(drain_known, !$isunknown(drain_i), clk_core_i, core_rst_n)
  // Error events wait at most a few cycles: the counter never overflows.
  `ACG_ASSERT(err_pending_bound, 32'(err_pending_q) + 32'(err_new) < (1 << ErrCountWidth),
              clk_core_i, core_rst_n)
`endif

endmodule
