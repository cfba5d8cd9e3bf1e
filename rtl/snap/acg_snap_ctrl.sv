// Run control of the snapshot unit (doc/units/snap.rst, "Sequence of a snapshot"): the arm
// checks, the strobe wait and resolution (captured port count less the start tag, divided by D
// rounding up, plus the offset), the past check against the overrun limit, the read bursts of
// the window and the drain of the bursts still in the read port.
// Function: a burst is min(groups left, BurstGroups) groups, requested only once all of its
// samples are below wr_idx; an ABORT or a band stop before the run ends the snapshot without a
// record, during the run through end_req_o to the packer. end_valid_o reports how a snapshot
// ended once its last record has left the packer and every burst requested has ended.
// Latency: absolute mode, arm_i to the first burst request 6 cycles when the samples are
// written; strobe mode, the cycle that sees the capture to the request 58 cycles. A burst request
// follows the previous one's handshake by at least one cycle.
// Handshakes: rd_req valid/ready per band, payload shared and held until the handshake; every
// other input or output is a one-cycle pulse or a level.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_snap_ctrl #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type band_status_t = logic,
  parameter type sbuf_rd_req_t = logic,
  localparam int unsigned NB = Cfg.num_bands,
  localparam int unsigned NP = Cfg.num_ports
) (
  input  logic                                     clk_i,             // core clock
  input  logic                                     rst_ni,            // core reset
  // Register window
  input  logic                                     arm_i,             // ARM (pulse)
  input  acg_snap_pkg::snap_req_t                  req_i,             // its values
  input  acg_snap_pkg::seq_t                       seq_i,             // its sequence
  input  logic                                     abort_i,           // ABORT (pulse)
  output logic                                     busy_o,            // SNAP_STATUS[0]
  output logic                                     waiting_o,         // SNAP_STATUS[1]
  output acg_pkg::sample_idx_t                     first_o,           // SNAP_FIRST
  output logic                                     end_valid_o,       // ended (pulse)
  output acg_snap_pkg::snap_status_e               end_status_o,      // how
  // Bands and front-end status
  input  band_status_t               [NB-1:0]      band_status_i,     // per band
  input  logic                       [NB-1:0][1:0] band_port_i,       // source port
  input  logic                       [NB-1:0][5:0] band_decim_i,      // factor D
  input  logic                       [NP-1:0]      fe_captured_i,     // capture held
  input  acg_pkg::port_count_t       [NP-1:0]      fe_capture_i,      // its count
  input  acg_pkg::port_count_t       [NP-1:0]      fe_start_tag_i,    // START_TAG
  // Snapshot read port of each band buffer
  output logic                       [NB-1:0]      rd_req_valid_o,    // burst request
  input  logic                       [NB-1:0]      rd_req_ready_i,
  output sbuf_rd_req_t                             rd_req_o,          // shared payload
  // Packer
  output logic                                     pack_start_o,      // run (pulse)
  output logic                       [   0:0]      pack_band_o,       // the band
  output acg_snap_pkg::seq_t                       pack_seq_o,        // its sequence
  output acg_pkg::sample_idx_t                     pack_first_o,      // n0
  output logic                       [  31:0]      pack_len_o,        // samples
  output logic                                     end_req_o,         // end (pulse)
  output acg_snap_pkg::snap_status_e               end_req_status_o,  // abort or stop
  input  logic                                     pack_taken_i,      // group taken
  input  logic                                     pack_burst_end_i,  // last taken
  input  logic                                     pack_done_i,       // final trailer
  input  acg_snap_pkg::snap_status_e               pack_status_i      // its status
);

  import acg_snap_pkg::*;

  localparam int unsigned L = Cfg.lane_samples;
  localparam int unsigned LShift = $clog2(L);
  localparam int unsigned IdxWidth = acg_pkg::SampleIdxWidth;
  // Samples a reader may trail the writer by (the read port's overrun limit).
  localparam int unsigned Depth = 8 * Cfg.sbuf_words - acg_pkg::SbufGuardSamples;
  localparam int unsigned BgWidth = $clog2(BurstGroups + 1);
  localparam int unsigned BsWidth = BgWidth + LShift;  // samples of a burst
  localparam int unsigned OutWidth = $clog2(OutstandingMax + 1);
  localparam int unsigned SWidth = IdxWidth + 2;  // signed index arithmetic

  typedef acg_pkg::sample_idx_t sample_idx_t;
  typedef logic signed [SWidth-1:0] sidx_t;

  // States of one snapshot
  typedef enum logic [3:0] {
    CtlIdle   = 4'd0,   // no snapshot
    CtlArm    = 4'd1,   // band and length checks
    CtlStrobe = 4'd2,   // waiting for the capture and the settled start tag
    CtlSub    = 4'd3,   // capture less start tag
    CtlDivide = 4'd4,   // serial division by D
    CtlOffset = 4'd5,   // plus SNAP_OFFSET
    CtlLimit  = 4'd6,   // overrun limit of the band
    CtlCheck  = 4'd7,   // start against the limit
    CtlRun    = 4'd8,   // read bursts
    CtlDrain  = 4'd9    // wait for the last record and the last burst
  } ctl_state_e;

  ctl_state_e                          state_d;
  ctl_state_e                          state_q;
  snap_req_t                           req_q;
  logic                                band_ok;
  logic                                len_ok;
  logic                                running;
  sample_idx_t                         wr_idx;
  logic                 [         1:0] port;
  logic                                captured;
  logic                                settled;
  logic                                finish;
  snap_status_e                        finish_status;
  // Strobe resolution
  acg_pkg::port_count_t                cap_q;
  acg_pkg::port_count_t                tag_q;
  logic                 [         5:0] decim_q;
  sidx_t                               x_q;
  sidx_t                               x_d;
  logic                                div_start;
  logic                                div_busy;
  logic                                div_done;
  sample_idx_t                         div_q;
  sidx_t                               n0_sum;
  // Past check and start
  sidx_t                               limit_d;
  sidx_t                               limit_q;
  sample_idx_t                         n0_d;
  sample_idx_t                         n0_q;
  logic                                n0_load;
  // Bursts
  sample_idx_t                         next_d;
  sample_idx_t                         next_q;  // first sample of the next burst
  logic                 [        31:0] groups_d;
  logic                 [        31:0] groups_q;  // groups not yet requested
  logic                 [ BgWidth-1:0] bg;
  logic                 [ BsWidth-1:0] bs;
  sidx_t                               avail_d;
  sidx_t                               avail_q;  // wr_idx - next_q, one cycle old
  logic                                settle_q;  // avail_q and groups_q not yet updated
  logic                                issue;
  logic                                req_valid_d;
  logic                                req_valid_q;
  sbuf_rd_req_t                        req_pl_q;
  sbuf_rd_req_t                        req_pl_d;
  logic                                req_hs;
  logic                 [OutWidth-1:0] out_d;
  logic                 [OutWidth-1:0] out_q;  // bursts requested and not ended
  logic                                pdone_d;
  logic                                pdone_q;  // the packer has sent the final trailer
  snap_status_e                        pstat_q;
  logic                                waiting_d;
  logic                                end_valid_d;
  logic                                band_ok_q;
  logic                                len_ok_q;
  logic                                div_started_q;
  logic                                waiting_q;
  seq_t                                seq_q;
  acg_pkg::port_count_t                cap_sel;
  acg_pkg::port_count_t                tag_sel;
  logic                 [         5:0] decim_sel;

  // -------------------------------------------------------------------------------------------
  // Band and port of the snapshot
  // -------------------------------------------------------------------------------------------
  always_comb begin : band_select
    running   = 1'b0;
    wr_idx    = '0;
    port      = '0;
    decim_sel = '0;
    band_ok   = 1'b0;
    for (int unsigned b = 0; b < NB; b++) begin
      if (32'(req_q.band) == b) begin
        running   = band_status_i[b].running;
        wr_idx    = band_status_i[b].wr_idx;
        port      = band_port_i[b];
        decim_sel = band_decim_i[b];
      end
      if (32'(req_i.band) == b) begin
        band_ok = band_status_i[b].running;
      end
    end
    captured = 1'b0;
    cap_sel  = '0;
    tag_sel  = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (32'(port) == p) begin
        captured = fe_captured_i[p];
        cap_sel  = fe_capture_i[p];
        tag_sel  = fe_start_tag_i[p];
      end
    end
    settled = wr_idx >= sample_idx_t'(SettleSamples);
    len_ok  = (req_i.len != '0) && (req_i.len[2:0] == 3'd0);
    x_d     = sidx_t'({2'b00, cap_q}) - sidx_t'({2'b00, tag_q});
  end

  // The strobe's values are taken in every strobe-wait cycle; the last one is the cycle that
  // sees the capture, so C, T and D come from the same cycle.
  `ACG_FFLNR(cap_q, cap_sel, state_q == CtlStrobe, clk_i)
  `ACG_FFLNR(tag_q, tag_sel, state_q == CtlStrobe, clk_i)
  `ACG_FFLNR(decim_q, decim_sel, state_q == CtlStrobe, clk_i)
  `ACG_FFLNR(x_q, x_d, state_q == CtlSub, clk_i)

  acg_snap_div #(
    .Width   (IdxWidth),
    .DivWidth(DecimWidth)
  ) u_div (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(div_start),
    .x_i    (x_q[IdxWidth-1:0]),
    .d_i    (decim_q),
    .busy_o (div_busy),
    .done_o (div_done),
    .q_o    (div_q)
  );

  // -------------------------------------------------------------------------------------------
  // Sequence of a snapshot
  // -------------------------------------------------------------------------------------------
  always_comb begin : sequence_next
    state_d          = state_q;
    finish           = 1'b0;
    finish_status    = SnapOk;
    div_start        = 1'b0;
    n0_load          = 1'b0;
    n0_d             = n0_q;
    n0_sum           = sidx_t'({2'b00, div_q}) + sidx_t'(req_q.offset);
    pack_start_o     = 1'b0;
    end_req_o        = 1'b0;
    end_req_status_o = SnapAborted;
    limit_d          = sidx_t'({2'b00, wr_idx}) - sidx_t'(Depth);
    case (state_q)
      CtlIdle: begin
        if (arm_i) begin
          state_d = CtlArm;
        end
      end
      CtlArm: begin
        n0_load = 1'b1;
        n0_d    = (req_q.mode == SnapModeIndex) ? req_q.start : '0;
        if (!band_ok_q) begin
          finish        = 1'b1;
          finish_status = SnapRefusedBand;
        end else if (!len_ok_q) begin
          finish        = 1'b1;
          finish_status = SnapRefusedLen;
        end else begin
          state_d = (req_q.mode == SnapModeIndex) ? CtlLimit : CtlStrobe;
        end
      end
      CtlStrobe: begin
        if (!running) begin
          finish        = 1'b1;
          finish_status = SnapBandStopped;
        end else if (captured && settled) begin
          state_d = CtlSub;
        end
      end
      CtlSub: begin
        // cap_q, tag_q and decim_q hold the strobe's values; x_q takes C - T.
        state_d = CtlDivide;
      end
      CtlDivide: begin
        // A division left running by an abort ends before this one starts; only the done pulse
        // of the division started here moves on.
        if (x_q < 0) begin
          finish        = 1'b1;
          finish_status = SnapRefusedBefore;
        end else if (!div_busy && !div_started_q) begin
          div_start = 1'b1;
        end else if (div_done && div_started_q) begin
          state_d = CtlOffset;
        end
      end
      CtlOffset: begin
        n0_load = 1'b1;
        n0_d    = n0_sum[IdxWidth-1:0];
        if (n0_sum < 0) begin
          finish        = 1'b1;
          finish_status = SnapRefusedBefore;
          n0_load       = 1'b0;
        end else begin
          state_d = CtlLimit;
        end
      end
      CtlLimit: begin
        state_d = CtlCheck;
      end
      CtlCheck: begin
        if (!running) begin
          finish        = 1'b1;
          finish_status = SnapBandStopped;
        end else if (sidx_t'({2'b00, n0_q}) < limit_q) begin
          finish        = 1'b1;
          finish_status = SnapRefusedOld;
        end else begin
          state_d      = CtlRun;
          pack_start_o = 1'b1;
        end
      end
      CtlRun: begin
        if (pack_done_i) begin
          state_d = CtlDrain;
        end else if (abort_i || !running) begin
          state_d          = CtlDrain;
          end_req_o        = 1'b1;
          end_req_status_o = abort_i ? SnapAborted : SnapBandStopped;
        end
      end
      CtlDrain: begin
        if (pdone_q && (out_q == '0) && !req_valid_q) begin
          finish        = 1'b1;
          finish_status = pstat_q;
        end
      end
      default: begin
        state_d = CtlIdle;
      end
    endcase
    // An ABORT before the run ends the snapshot without a record, whatever the step.
    if (abort_i && (state_q inside {CtlArm, CtlStrobe, CtlSub, CtlDivide, CtlOffset, CtlLimit,
                                    CtlCheck})) begin
      finish        = 1'b1;
      finish_status = SnapAborted;
      pack_start_o  = 1'b0;
    end
    if (finish) begin
      state_d = CtlIdle;
    end
  end

  `ACG_FF(state_q, state_d, CtlIdle, clk_i, rst_ni)
  `ACG_FFLNR(req_q, req_i, arm_i && (state_q == CtlIdle), clk_i)
  `ACG_FFLNR(band_ok_q, band_ok, arm_i && (state_q == CtlIdle), clk_i)
  `ACG_FFLNR(len_ok_q, len_ok, arm_i && (state_q == CtlIdle), clk_i)
  `ACG_FF(div_started_q, (state_q == CtlDivide) && (div_started_q || div_start), 1'b0, clk_i,
          rst_ni)
  `ACG_FFL(n0_q, n0_d, n0_load, '0, clk_i, rst_ni)
  `ACG_FFNR(limit_q, limit_d, clk_i)

  // -------------------------------------------------------------------------------------------
  // Read bursts: a burst once all of its samples are written, next index and groups left
  // -------------------------------------------------------------------------------------------
  always_comb begin : burst_issue
    bg = (groups_q >= BurstGroups) ? BgWidth'(BurstGroups) : BgWidth'(groups_q);
    bs = BsWidth'(bg) << LShift;
    avail_d = sidx_t'({2'b00, wr_idx}) - sidx_t'({2'b00, next_q});
    issue = (state_q == CtlRun) && !pack_done_i && !settle_q && !req_valid_q
         && (groups_q != '0) && !avail_q[SWidth-1] && (avail_q >= sidx_t'(bs));
    for (int unsigned b = 0; b < NB; b++) begin
      rd_req_valid_o[b] = req_valid_q && (32'(req_q.band) == b);
    end
    req_hs = |(rd_req_valid_o & rd_req_ready_i);
    req_valid_d = req_valid_q;
    req_pl_d = req_pl_q;
    if (req_hs) begin
      req_valid_d = 1'b0;
    end
    if (issue) begin
      req_valid_d         = 1'b1;
      req_pl_d            = '0;
      req_pl_d.start_idx  = next_q;
      req_pl_d.num_groups = acg_pkg::SlotGroupsWidth'(bg);
      req_pl_d.tag        = seq_q[acg_pkg::SbufTagWidth-1:0];
    end
    next_d   = next_q;
    groups_d = groups_q;
    if (pack_start_o) begin
      next_d   = n0_q;
      groups_d = req_q.len >> LShift;
    end else if (issue) begin
      next_d   = next_q + sample_idx_t'(bs);
      groups_d = groups_q - 32'(bg);
    end
    out_d = out_q + OutWidth'(req_hs) - OutWidth'(pack_burst_end_i);
    rd_req_o = req_pl_q;
  end

  `ACG_FFLNR(seq_q, seq_i, arm_i && (state_q == CtlIdle), clk_i)
  `ACG_FFLNR(next_q, next_d, pack_start_o || issue, clk_i)
  `ACG_FFLNR(groups_q, groups_d, pack_start_o || issue, clk_i)
  `ACG_FFNR(avail_q, avail_d, clk_i)
  // The cycle after a request is registered, avail_q and bg still describe the old next index.
  `ACG_FF(settle_q, issue || pack_start_o, 1'b1, clk_i, rst_ni)
  `ACG_FF(req_valid_q, req_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(req_pl_q, req_pl_d, issue, clk_i)
  `ACG_FF(out_q, out_d, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Packer end, waiting flag and the end report
  // -------------------------------------------------------------------------------------------
  always_comb begin : end_report
    pdone_d = pdone_q;
    if (pack_start_o) begin
      pdone_d = 1'b0;
    end else if (pack_done_i) begin
      pdone_d = 1'b1;
    end
    waiting_d = waiting_q;
    if (arm_i && (state_q == CtlIdle)) begin
      waiting_d = 1'b1;
    end else if (pack_taken_i || finish) begin
      waiting_d = 1'b0;
    end
    end_valid_d = finish;
  end

  `ACG_FF(pdone_q, pdone_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(pstat_q, pack_status_i, pack_done_i, clk_i)
  `ACG_FF(waiting_q, waiting_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(end_valid_o, end_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(end_status_o, finish_status, finish, clk_i)

  assign busy_o       = (state_q != CtlIdle) || end_valid_o;
  assign waiting_o    = waiting_q;
  assign first_o      = n0_q;
  assign pack_band_o  = req_q.band;
  assign pack_seq_o   = seq_q;
  assign pack_first_o = n0_q;
  assign pack_len_o   = req_q.len;

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_group, (L <= BeatSamples) && (BeatSamples % L == 0))
  `ACG_ASSERT_INIT(check_burst, BurstGroups <= acg_pkg::SlotGroupsMax)
  `ACG_ASSERT_INIT(check_bands, NB <= 2)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({arm_i, abort_i, pack_taken_i, pack_burst_end_i,
                                         pack_done_i, rd_req_ready_i}), clk_i, rst_ni)
  `ACG_ASSERT(req_onehot, $onehot0(rd_req_valid_o), clk_i, rst_ni)
  `ACG_ASSERT(req_held, req_valid_q && !req_hs |=> req_valid_q && $stable(req_pl_q), clk_i, rst_ni)
  // A burst is requested only once every one of its samples is below the write index.
  sidx_t chk_req_end;
  assign chk_req_end = sidx_t'({2'b00, rd_req_o.start_idx}) + sidx_t'(32'(rd_req_o.num_groups) * L);
  `ACG_ASSERT(req_written, req_hs && running |-> (chk_req_end <= sidx_t'({2'b00, wr_idx})), clk_i,
              rst_ni)
  `ACG_ASSERT(req_in_run, issue |-> (state_q == CtlRun), clk_i, rst_ni)
  `ACG_ASSERT(outstanding_bound, 32'(out_q) <= OutstandingMax, clk_i, rst_ni)
  `ACG_ASSERT(outstanding_no_underflow, pack_burst_end_i |-> (out_q != '0) || req_hs, clk_i, rst_ni)
  `ACG_ASSERT(arm_only_idle, arm_i |-> (state_q == CtlIdle), clk_i, rst_ni)
  `ACG_ASSERT(pack_done_in_run, pack_done_i |-> (state_q inside {CtlRun, CtlDrain}), clk_i, rst_ni)
  `ACG_ASSERT(one_end_per_arm, end_valid_o |-> !$past(end_valid_o), clk_i, rst_ni)
  // Bursts follow each other: each starts where the previous one ended.
  sample_idx_t chk_next_q;
  `ACG_FFLNR(chk_next_q, rd_req_o.start_idx + sample_idx_t'(32'(rd_req_o.num_groups) * L), req_hs,
             clk_i)
  logic chk_first_q;
  `ACG_FF(chk_first_q, pack_start_o ? 1'b1 : (req_hs ? 1'b0 : chk_first_q), 1'b0, clk_i, rst_ni)
  `ACG_ASSERT(bursts_contiguous, req_hs && !chk_first_q |-> (rd_req_o.start_idx == chk_next_q),
              clk_i, rst_ni)
`endif

endmodule
