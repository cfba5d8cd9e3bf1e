// Lock, C/N0 and bit-sync unit (doc/units/lock.rst): takes every closed epoch of every lane,
// updates the channel's lock detectors, C/N0 estimate, bit or symbol synchronization, symbols
// and false-lock detector, and hands the epoch with its lock_info_t to the loop engine.
//
// Function: a four-phase frame; in phase 0 a round-robin choice among the lanes whose epoch is
// eligible (its channel has no epoch in the unit, the epoch buffer has room, no command waits,
// the output does not hold the buffer's read word) reads the channel's parameters; in phase 1
// (offset t = 0) the epoch is taken (epoch_ready_o), written into the epoch buffer and its
// prompt enters the fixed-latency pipeline of acg_lock_front, acg_lock_srch and acg_lock_cn0.
// At t = 21 the results are written into the channel's output word and LOCK_STAT. The oldest
// completed epoch is read from the buffer in phase 2, its output word in phase 3, and offered
// on out_o from phase 0 until taken.
// Latency: LockLatency (27) cycles from the intake to out_valid_o with the output free; one epoch
// per four cycles.
// Handshakes: epoch_valid_i/epoch_ready_o per lane (ready registered, one pulse per taken
// epoch); out_valid_o/out_ready_i (valid and payload held until taken); register window pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lock #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type epoch_out_t = acg_lock_pkg::epoch_out_t,
  parameter type lock_epoch_t = acg_lock_pkg::lock_epoch_t,
  parameter type chan_idx_t = acg_lock_pkg::chan_idx_t,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,
  parameter int unsigned EpochDepth = 16,
  localparam int unsigned NL = Cfg.num_lanes,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned NF = Cfg.num_fingers
) (
  input  logic                 clk_i,            // core clock
  input  logic                 rst_ni,           // asynchronous reset, active low
  // Epochs from the lanes
  input  logic        [NL-1:0] epoch_valid_i,
  output logic        [NL-1:0] epoch_ready_o,
  input  epoch_out_t  [NL-1:0] epoch_i,
  // Epochs with their lock results to the loop engine
  output logic                 out_valid_o,
  input  logic                 out_ready_i,
  output lock_epoch_t          out_o,
  // Register window 0x0B000 .. 0x0BFFF
  input  logic                 reg_req_valid_i,  // access, one-cycle pulse
  input  reg_req_t             reg_req_i,
  output logic                 reg_rsp_valid_o,  // answer one cycle later, pulse
  output reg_rsp_t             reg_rsp_o,
  // Events and power control
  output logic                 evt_lock_o,       // IRQ_STATUS bit 24 event
  output logic                 idle_o            // nothing in the unit, no command
);

  import acg_lock_pkg::*;

  localparam int unsigned ChanWidth = $clog2(NC);
  localparam int unsigned LaneWidth = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned BufAddrWidth = $clog2(EpochDepth);
  localparam int unsigned CountWidthBuf = BufAddrWidth + 1;
  localparam int unsigned HistWords = NC * LenMax;
  localparam int unsigned HistAddrWidth = $clog2(HistWords);
  localparam int unsigned EpochBits = $bits(epoch_out_t);
  localparam int unsigned NumCopies = 6;  // channel copies at t = 0, 4, .., 20
  localparam int unsigned T0 = 0;
  localparam int unsigned T13 = 13;
  localparam int unsigned T15 = 15;
  localparam int unsigned T21 = TDone;

  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [BufAddrWidth-1:0] buf_addr_t;
  typedef logic [CountWidthBuf-1:0] buf_cnt_t;
  typedef logic [HistAddrWidth-1:0] haddr_t;
  typedef logic [1:0] phase_t;

  // ---------------------------------------------------------------------------------------------
  // Frame phase and the schedule (vld[t]: an epoch is at offset t)
  // ---------------------------------------------------------------------------------------------
  phase_t                  phase_q;
  logic   [NumOffsets-1:0] vld_d;
  logic   [NumOffsets-1:0] vld_q;
  logic   [NumOffsets-1:0] vld;
  logic                    ph_choose;
  logic                    ph_intake;
  logic                    ph_buf_read;
  logic                    ph_out_read;

  `ACG_FF(phase_q, phase_q + phase_t'(1), '0, clk_i, rst_ni)

  assign ph_choose   = (phase_q == phase_t'(PhaseIntake - 1));
  assign ph_intake   = (phase_q == phase_t'(PhaseIntake));
  assign ph_buf_read = (phase_q == phase_t'(PhaseOutRead));
  assign ph_out_read = (phase_q == phase_t'(PhaseOutRead + 1));

  // ---------------------------------------------------------------------------------------------
  // Registers, commands, per-channel flags
  // ---------------------------------------------------------------------------------------------
  lock_glob_t                     glob;
  logic                           block;
  logic                           cmd_busy;
  logic                           pipe_empty;
  logic                           cmd_wr;
  logic                           cmd_mark;
  logic                           cmd_rd;
  chan_t                          cmd_chan;
  lock_par_t                      cmd_par;
  lock_ct_t                       cmd_ct;
  lock_pl_t                       cmd_pl;
  lock_sr_t                       cmd_sr;
  lock_cs_t                       cmd_cs;
  lock_par_t                      par_rd_data;
  logic                           rd_marked_q;
  logic                           stat_valid;
  chan_t                          stat_chan;
  acg_pkg::lock_status_t          stat;
  logic                           taken;

  logic                  [NC-1:0] written_d;
  logic                  [NC-1:0] written_q;
  logic                  [NC-1:0] mark_d;
  logic                  [NC-1:0] mark_q;
  logic                  [NC-1:0] inflight_d;
  logic                  [NC-1:0] inflight_q;

  acg_lock_regs #(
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
    .glob_o         (glob),
    .block_o        (block),
    .busy_o         (cmd_busy),
    .pipe_empty_i   (pipe_empty),
    .cmd_wr_o       (cmd_wr),
    .cmd_mark_o     (cmd_mark),
    .cmd_rd_o       (cmd_rd),
    .cmd_chan_o     (cmd_chan),
    .cmd_par_o      (cmd_par),
    .rd_par_i       (par_rd_data),
    .rd_ct_i        (cmd_ct),
    .rd_pl_i        (cmd_pl),
    .rd_sr_i        (cmd_sr),
    .rd_cs_i        (cmd_cs),
    .rd_marked_i    (rd_marked_q),
    .epoch_taken_i  (taken),
    .stat_valid_i   (stat_valid),
    .stat_chan_i    (stat_chan),
    .stat_i         (stat),
    .evt_lock_o     (evt_lock_o)
  );

  `ACG_FF(rd_marked_q, mark_q[cmd_chan], 1'b1, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Intake: choice in phase 0, parameters read, epoch taken in phase 1
  // ---------------------------------------------------------------------------------------------
  buf_cnt_t            count_q;
  buf_cnt_t            count_d;
  buf_cnt_t            done_q;
  buf_cnt_t            done_d;
  buf_addr_t           wr_ptr_q;
  buf_addr_t           rd_ptr_q;
  logic                out_hold;
  logic                out_taken;
  logic       [NL-1:0] eligible;
  logic                choose;
  lane_t               pick;
  lane_t               last_q;
  logic                sel_q;
  lane_t               sel_lane_q;
  epoch_out_t          sel_epoch;

  always_comb begin : intake_choice
    for (int unsigned l = 0; l < NL; l++) begin
      eligible[l] = epoch_valid_i[l] && !inflight_q[epoch_i[l].chan];
    end
    choose = ph_choose && (eligible != '0) && !block && (count_q < buf_cnt_t'(EpochDepth))
          && (!out_hold || out_taken);
    // Round robin: the lane after the last taken one first.
    pick = '0;
    for (int unsigned n = NL; n > 0; n--) begin
      if (eligible[(32'(last_q)+n)%NL]) begin
        pick = lane_t'((32'(last_q) + n) % NL);
      end
    end
  end

  `ACG_FFL(sel_lane_q, pick, choose, '0, clk_i, rst_ni)
  `ACG_FFL(last_q, pick, choose, '0, clk_i, rst_ni)

  assign sel_epoch = epoch_i[sel_lane_q];
  assign taken     = sel_q;

  always_comb begin : intake_ready
    epoch_ready_o = '0;
    if (sel_q) begin
      epoch_ready_o[sel_lane_q] = 1'b1;
    end
  end

  // Parameter RAM: read in phase 0 (intake), at t = 13 (C/N0 offset, correction word) and by a
  // READ command; written by WRITE.
  logic  par_rd;
  chan_t par_rd_addr;
  chan_t chan_copy_q [NumCopies];

  always_comb begin : par_read_port
    par_rd      = choose || vld[T13] || cmd_rd;
    par_rd_addr = epoch_i[pick].chan;
    if (vld[T13]) begin
      par_rd_addr = chan_copy_q[3];
    end else if (cmd_rd) begin
      par_rd_addr = cmd_chan;
    end
  end

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_par_t))
  ) u_par_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (par_rd),
    .rd_addr_i(par_rd_addr),
    .rd_data_o(par_rd_data),
    .wr_req_i (cmd_wr),
    .wr_addr_i(cmd_chan),
    .wr_data_i(cmd_par),
    .wr_mask_i(1'b1)
  );

  // Offset 0: the epoch's fields and parameters.
  chan_t                     chan0_q;
  acg_pkg::chan_gen_t        gen0_q;
  logic                      eidx0_q;
  logic signed        [31:0] acc_i0_q;
  logic signed        [31:0] acc_q0_q;
  lock_par_t                 par0_q;
  logic                      en0_d;
  logic                      en0_q;
  logic                      mark0_q;

  logic signed        [31:0] prompt_i;
  logic signed        [31:0] prompt_q;

  // The prompt finger (a WRITE refuses fp >= NF; an unwritten channel is not enabled).
  always_comb begin : prompt_select
    prompt_i = '0;
    prompt_q = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      if (32'(par_rd_data.fp) == f) begin
        prompt_i = sel_epoch.acc_i[f];
        prompt_q = sel_epoch.acc_q[f];
      end
    end
  end

  assign en0_d = written_q[sel_epoch.chan] && par_rd_data.enable;

  `ACG_FFLNR(chan0_q, sel_epoch.chan, vld[T0], clk_i)
  `ACG_FFLNR(gen0_q, sel_epoch.gen, vld[T0], clk_i)
  `ACG_FFLNR(eidx0_q, sel_epoch.epoch_idx == '0, vld[T0], clk_i)
  `ACG_FFLNR(acc_i0_q, prompt_i, vld[T0], clk_i)
  `ACG_FFLNR(acc_q0_q, prompt_q, vld[T0], clk_i)
  `ACG_FFLNR(par0_q, par_rd_data, vld[T0], clk_i)
  `ACG_FFLNR(en0_q, en0_d, vld[T0], clk_i)
  `ACG_FFLNR(mark0_q, mark_q[sel_epoch.chan], vld[T0], clk_i)

  // Channel copies: copy i is loaded at t = 4 i and read at t = 4 i + 1 .. 4 i + 4.
  for (genvar i = 0; i < NumCopies; i++) begin : gen_chan_copy
    if (i == 0) begin : gen_first
      assign chan_copy_q[0] = chan0_q;
    end else begin : gen_next
      `ACG_FFLNR(chan_copy_q[i], chan_copy_q[i-1], vld[4*i], clk_i)
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Schedule and per-channel flags
  // ---------------------------------------------------------------------------------------------
  always_comb begin : schedule_next
    vld_d    = {vld_q[NumOffsets-2:0], 1'b0};
    vld_d[0] = choose;
  end

  `ACG_FF(vld_q, vld_d, '0, clk_i, rst_ni)

  // vld[0] is the intake cycle (the choice of the cycle before, registered).
  assign vld        = vld_q;
  assign sel_q      = vld_q[T0];
  assign pipe_empty = (vld_q == '0) && !choose;

  always_comb begin : channel_flags_next
    written_d  = written_q;
    mark_d     = mark_q;
    inflight_d = inflight_q;
    if (sel_q) begin
      inflight_d[sel_epoch.chan] = 1'b1;
      mark_d[sel_epoch.chan]     = !en0_d;
    end
    if (out_taken) begin
      inflight_d[out_o.epoch.chan] = 1'b0;
    end
    if (cmd_mark) begin
      mark_d[cmd_chan] = 1'b1;
    end
    if (cmd_wr) begin
      written_d[cmd_chan] = 1'b1;
    end
  end

  `ACG_FF(written_q, written_d, '0, clk_i, rst_ni)
  `ACG_FF(mark_q, mark_d, '1, clk_i, rst_ni)
  `ACG_FF(inflight_q, inflight_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------------------------
  logic                                    sr_sync;
  logic        [             LenWidth-1:0] sr_edge;
  logic                                    f_hist_rd;
  haddr_t                                  f_hist_rd_addr;
  logic                                    f_hist_wr;
  haddr_t                                  f_hist_wr_addr;
  lock_hist_t                              f_hist_wr_data;
  logic                                    s_hist_rd;
  haddr_t                                  s_hist_rd_addr;
  logic                                    s_hist_wr;
  haddr_t                                  s_hist_wr_addr;
  lock_hist_t                              s_hist_wr_data;
  lock_hist_t                              hist_rd_data;
  logic                                    p_rst;
  logic                                    p_en;
  haddr_t                                  p_haddr;
  logic                                    p_srch_on;
  logic                                    p_first_round;
  logic                                    p_round_start;
  logic                                    p_round_end;
  logic        [             LenWidth-1:0] p_bin_idx;
  logic                                    p_sync_b;
  logic        [             LenWidth-1:0] p_edge_b;
  logic                                    p_blk_end;
  logic                                    p_sym_end;
  logic                                    p_sym_valid;
  logic                                    p_res_en;
  logic signed [             SumWidth-1:0] p_si;
  logic signed [             SumWidth-1:0] p_sq;
  logic        [            WideWidth-1:0] p_w;
  logic                                    p_sym_bit;
  logic signed [acg_pkg::SymSoftWidth-1:0] p_sym_soft;
  logic                                    p_opt;
  logic                                    p_pess;
  logic                                    p_false_lock;
  logic                                    p_fll_corr;
  logic                                    p_corr_pos;
  logic        [             NbpWidth-1:0] p_nbp;
  logic                                    p_sync;
  logic        [             Cn0Width-1:0] p_cn0;
  logic                                    p_cn0_valid;
  logic                                    p_code_lock;
  logic        [             Cn0Width-1:0] cn0_ofs15_q;

  acg_lock_front #(
    .Cfg(Cfg)
  ) u_front (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .vld_i         (vld),
    .intake_chan_i (sel_epoch.chan),
    .chan_i        (chan0_q),
    .gen_i         (gen0_q),
    .eidx0_i       (eidx0_q),
    .acc_i_i       (acc_i0_q),
    .acc_q_i       (acc_q0_q),
    .par_i         (par0_q),
    .en_i          (en0_q),
    .mark_i        (mark0_q),
    .glob_i        (glob),
    .sr_sync_i     (sr_sync),
    .sr_edge_i     (sr_edge),
    .hist_rd_o     (f_hist_rd),
    .hist_rd_addr_o(f_hist_rd_addr),
    .hist_rd_data_i(hist_rd_data),
    .hist_wr_o     (f_hist_wr),
    .hist_wr_addr_o(f_hist_wr_addr),
    .hist_wr_data_o(f_hist_wr_data),
    .rst_o         (p_rst),
    .en_o          (p_en),
    .haddr_o       (p_haddr),
    .srch_on_o     (p_srch_on),
    .first_round_o (p_first_round),
    .round_start_o (p_round_start),
    .round_end_o   (p_round_end),
    .bin_idx_o     (p_bin_idx),
    .sync_b_o      (p_sync_b),
    .edge_b_o      (p_edge_b),
    .blk_end_o     (p_blk_end),
    .sym_end_o     (p_sym_end),
    .sym_valid_o   (p_sym_valid),
    .res_en_o      (p_res_en),
    .si_o          (p_si),
    .sq_o          (p_sq),
    .w_o           (p_w),
    .sym_bit_o     (p_sym_bit),
    .sym_soft_o    (p_sym_soft),
    .opt_o         (p_opt),
    .pess_o        (p_pess),
    .false_lock_o  (p_false_lock),
    .fll_corr_o    (p_fll_corr),
    .corr_pos_o    (p_corr_pos),
    .cmd_rd_i      (cmd_rd),
    .cmd_chan_i    (cmd_chan),
    .cmd_ct_o      (cmd_ct),
    .cmd_pl_o      (cmd_pl)
  );

  acg_lock_srch #(
    .Cfg(Cfg)
  ) u_srch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .vld_i         (vld),
    .intake_chan_i (sel_epoch.chan),
    .chan_t10_i    (chan_copy_q[2]),
    .chan_t16_i    (chan_copy_q[3]),
    .glob_i        (glob),
    .rst_i         (p_rst),
    .en_i          (p_en),
    .haddr_i       (p_haddr),
    .srch_on_i     (p_srch_on),
    .first_round_i (p_first_round),
    .round_start_i (p_round_start),
    .round_end_i   (p_round_end),
    .bin_idx_i     (p_bin_idx),
    .sync_b_i      (p_sync_b),
    .edge_b_i      (p_edge_b),
    .nbp_i         (p_nbp),
    .sr_sync_o     (sr_sync),
    .sr_edge_o     (sr_edge),
    .hist_rd_o     (s_hist_rd),
    .hist_rd_addr_o(s_hist_rd_addr),
    .hist_rd_data_i(hist_rd_data),
    .hist_wr_o     (s_hist_wr),
    .hist_wr_addr_o(s_hist_wr_addr),
    .hist_wr_data_o(s_hist_wr_data),
    .sync_o        (p_sync),
    .cmd_rd_i      (cmd_rd),
    .cmd_chan_i    (cmd_chan),
    .cmd_sr_o      (cmd_sr)
  );

  acg_lock_cn0 #(
    .Cfg(Cfg)
  ) u_cn0 (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .vld_i      (vld),
    .chan_t10_i (chan_copy_q[2]),
    .chan_t20_i (chan_copy_q[4]),
    .glob_i     (glob),
    .win_i      (par0_q.win),
    .cn0_ofs_i  (cn0_ofs15_q),
    .rst_i      (p_rst),
    .en_i       (p_en),
    .blk_end_i  (p_blk_end),
    .si_i       (p_si),
    .sq_i       (p_sq),
    .w_i        (p_w),
    .nbp_o      (p_nbp),
    .cn0_o      (p_cn0),
    .cn0_valid_o(p_cn0_valid),
    .code_lock_o(p_code_lock),
    .cmd_rd_i   (cmd_rd),
    .cmd_chan_i (cmd_chan),
    .cmd_cs_o   (cmd_cs)
  );

  // History and bin RAM: lane 0 written by acg_lock_front at t = 4, lane 1 by acg_lock_srch at
  // t = 11; read at t = 3 and t = 8.
  logic                       hist_rd;
  haddr_t                     hist_rd_addr;
  logic                       hist_wr;
  haddr_t                     hist_wr_addr;
  lock_hist_t                 hist_wr_data;
  logic       [HistLanes-1:0] hist_wr_mask;

  always_comb begin : hist_ports
    hist_rd      = f_hist_rd || s_hist_rd;
    hist_rd_addr = f_hist_rd ? f_hist_rd_addr : s_hist_rd_addr;
    hist_wr      = f_hist_wr || s_hist_wr;
    hist_wr_addr = f_hist_wr ? f_hist_wr_addr : s_hist_wr_addr;
    hist_wr_data = f_hist_wr ? f_hist_wr_data : s_hist_wr_data;
    hist_wr_mask = f_hist_wr ? 2'b01 : 2'b10;
  end

  acg_ram_2p #(
    .Words    (HistWords),
    .DataWidth($bits(lock_hist_t)),
    .MaskWidth(HistLanes)
  ) u_hist_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (hist_rd),
    .rd_addr_i(hist_rd_addr),
    .rd_data_o(hist_rd_data),
    .wr_req_i (hist_wr),
    .wr_addr_i(hist_wr_addr),
    .wr_data_i(hist_wr_data),
    .wr_mask_i(hist_wr_mask)
  );

  // ---------------------------------------------------------------------------------------------
  // Result assembly: copies up to t = 21, the carrier correction from the second parameter read
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                                    en;
    logic                                    sym_end;
    logic                                    sym_valid;
    logic                                    sym_bit;
    logic signed [acg_pkg::SymSoftWidth-1:0] sym_soft;
  } sym_copy_t;

  typedef struct packed {
    logic opt;
    logic pess;
    logic false_lock;
    logic fll_corr;
    logic corr_pos;
  } lock_copy_t;

  sym_copy_t          sym10_q;
  sym_copy_t          sym14_q;
  sym_copy_t          sym18_q;
  lock_copy_t         lck13_q;
  lock_copy_t         lck17_q;
  logic               sync19_q;
  logic signed [31:0] carr15_d;
  logic signed [31:0] carr15_q;
  logic signed [31:0] carr19_q;

  `ACG_FFLNR(sym10_q, (sym_copy_t'{en: p_res_en, sym_end: p_sym_end, sym_valid: p_sym_valid,
                                  sym_bit: p_sym_bit, sym_soft: p_sym_soft}), vld[10], clk_i)
  `ACG_FFLNR(sym14_q, sym10_q, vld[14], clk_i)
  `ACG_FFLNR(sym18_q, sym14_q, vld[18], clk_i)
  `ACG_FFLNR(lck13_q, (lock_copy_t'{opt: p_opt, pess: p_pess, false_lock: p_false_lock,
                                   fll_corr: p_fll_corr, corr_pos: p_corr_pos}), vld[T13], clk_i)
  `ACG_FFLNR(lck17_q, lck13_q, vld[17], clk_i)
  `ACG_FFLNR(sync19_q, p_sync, vld[19], clk_i)

  // The parameter word of the t = 13 read is valid at t = 14..15.
  always_comb begin : correction
    carr15_d = '0;
    if (lck13_q.fll_corr) begin
      carr15_d = lck13_q.corr_pos ? par_rd_data.corr : -par_rd_data.corr;
    end
  end

  `ACG_FFLNR(carr15_q, carr15_d, vld[T15], clk_i)
  `ACG_FFLNR(cn0_ofs15_q, par_rd_data.cn0_ofs, vld[T15], clk_i)
  `ACG_FFLNR(carr19_q, carr15_q, vld[19], clk_i)

  // corr_pos is used at t = 15 from the first copy only.
  logic unused_copy;

  assign unused_copy = lck17_q.corr_pos;

  // t = 21: output word, status and change bits.
  acg_pkg::lock_info_t info21;
  logic                out_wr;

  always_comb begin : result_assembly
    info21                   = '0;
    info21.status.opt_lock   = lck17_q.opt;
    info21.status.pess_lock  = lck17_q.pess;
    info21.status.code_lock  = p_code_lock;
    info21.status.cn0_valid  = p_cn0_valid;
    info21.status.bit_sync   = sync19_q;
    info21.status.false_lock = lck17_q.false_lock;
    info21.cn0               = p_cn0;
    info21.sym_end           = sym18_q.sym_end;
    info21.sym_valid         = sym18_q.sym_valid;
    info21.sym_bit           = sym18_q.sym_bit;
    info21.sym_soft          = sym18_q.sym_soft;
    info21.fll_corr          = lck17_q.fll_corr;
    info21.carr_corr         = carr19_q;
    if (!sym18_q.en) begin
      info21 = '0;
    end
    out_wr     = vld[T21];
    stat_valid = vld[T21];
    stat_chan  = chan_copy_q[5];
    stat       = info21.status;
  end

  // ---------------------------------------------------------------------------------------------
  // Output words (per channel) and the epoch buffer
  // ---------------------------------------------------------------------------------------------
  logic                out_seq_q;
  logic                out_valid_q;
  logic                buf_read;
  logic                buf_req;
  epoch_out_t          buf_rdata;
  acg_pkg::lock_info_t out_info;

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(acg_pkg::lock_info_t))
  ) u_out_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (out_seq_q),
    .rd_addr_i(buf_rdata.chan),
    .rd_data_o(out_info),
    .wr_req_i (out_wr),
    .wr_addr_i(stat_chan),
    .wr_data_i(info21),
    .wr_mask_i(1'b1)
  );

  // The buffer's read word must stay stable while offered: no write from its read until the
  // output is taken (the intake condition above).
  always_comb begin : output_sequence
    out_hold  = out_seq_q || out_valid_q;
    out_taken = out_valid_q && out_ready_i;
    buf_read  = ph_buf_read && (done_q != '0) && !out_hold;
    buf_req   = buf_read || sel_q;
  end

  acg_ram_1p #(
    .Words    (EpochDepth),
    .DataWidth(EpochBits),
    .ReadHold (1'b0)
  ) u_epoch_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (buf_req),
    .we_i   (sel_q),
    .addr_i (sel_q ? wr_ptr_q : rd_ptr_q),
    .wdata_i(sel_epoch),
    .wmask_i(1'b1),
    .rdata_o(buf_rdata)
  );

  always_comb begin : counters_next
    count_d = count_q;
    done_d  = done_q;
    if (sel_q) count_d = count_d + buf_cnt_t'(1);
    if (out_taken) count_d = count_d - buf_cnt_t'(1);
    if (vld[T21]) done_d = done_d + buf_cnt_t'(1);
    if (buf_read) done_d = done_d - buf_cnt_t'(1);
  end

  `ACG_FF(count_q, count_d, '0, clk_i, rst_ni)
  `ACG_FF(done_q, done_d, '0, clk_i, rst_ni)
  `ACG_FFL(wr_ptr_q, wr_ptr_q + buf_addr_t'(1), sel_q, '0, clk_i, rst_ni)
  `ACG_FFL(rd_ptr_q, rd_ptr_q + buf_addr_t'(1), out_taken, '0, clk_i, rst_ni)
  `ACG_FF(out_seq_q, buf_read, 1'b0, clk_i, rst_ni)
  `ACG_FF(out_valid_q, out_seq_q || (out_valid_q && !out_ready_i), 1'b0, clk_i, rst_ni)

  assign out_valid_o = out_valid_q;
  assign out_o.epoch = buf_rdata;
  assign out_o.lock  = out_info;
  assign idle_o      = (count_q == '0) && !cmd_busy && !sel_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_depth, acg_pkg::acg_is_pow2(EpochDepth
                   ) && (EpochDepth >= 8) && (EpochDepth <= 64))
  `ACG_ASSERT_INIT(check_chan_type, $bits(chan_idx_t) == ChanWidth)
  `ACG_ASSERT_INIT(check_out_type, $bits(lock_epoch_t) == EpochBits + $bits(acg_pkg::lock_info_t))
  `ACG_ASSERT_INIT(check_fingers, NF <= 8)

`ifdef ACG_ASSERTIONS_ENABLED
  // Handshakes: the output holds valid and payload until taken.
  `ACG_ASSERT(out_valid_held, (out_valid_o && !out_ready_i) |=> out_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(out_payload_held, (out_valid_o && !out_ready_i) |=> $stable(out_o), clk_i, rst_ni)
  `ACG_ASSERT(out_known, out_valid_o |-> !$isunknown(out_o), clk_i, rst_ni)
  // A lane's epoch is taken only while offered; one lane at a time.
  `ACG_ASSERT(ready_when_valid, ((epoch_ready_o & ~epoch_valid_i) == '0), clk_i, rst_ni)
  `ACG_ASSERT(ready_onehot, $onehot0(epoch_ready_o), clk_i, rst_ni)
  // Counters and the interlock.
  `ACG_ASSERT(count_bound, count_q <= buf_cnt_t'(EpochDepth), clk_i, rst_ni)
  `ACG_ASSERT(done_bound, done_q <= count_q, clk_i, rst_ni)
  `ACG_ASSERT(no_count_underflow, out_taken |-> (count_q != '0), clk_i, rst_ni)
  `ACG_ASSERT(no_done_underflow, buf_read |-> (done_q != '0), clk_i, rst_ni)
  `ACG_ASSERT(intake_not_in_flight, sel_q |-> !inflight_q[sel_epoch.chan], clk_i, rst_ni)
  `ACG_ASSERT(taken_was_in_flight, out_taken |-> inflight_q[out_o.epoch.chan], clk_i, rst_ni)
  `ACG_ASSERT(intake_phase, sel_q |-> ph_intake, clk_i, rst_ni)
  `ACG_ASSERT(one_epoch_per_frame, $onehot0({vld[T0], vld[1], vld[2], vld[3]}), clk_i, rst_ni)
  `ACG_ASSERT(out_read_phase, out_seq_q |-> ph_out_read, clk_i, rst_ni)
  `ACG_ASSERT(hist_one_reader, !(f_hist_rd && s_hist_rd), clk_i, rst_ni)
  `ACG_ASSERT(hist_one_writer, !(f_hist_wr && s_hist_wr), clk_i, rst_ni)
  `ACG_ASSERT(par_read_one_user, $onehot0({choose, vld[T13], cmd_rd}), clk_i, rst_ni)
  `ACG_ASSERT(buf_write_not_held, sel_q |-> !out_hold, clk_i, rst_ni)
  `ACG_COVER(all_lanes_waiting, &epoch_valid_i, clk_i, rst_ni)
`endif

endmodule
