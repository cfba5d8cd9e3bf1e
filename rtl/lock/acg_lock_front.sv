// Lock unit, first half of the pipeline (doc/units/lock.rst): restart decision, prompt, symbol
// timing and block counter, phase lock detectors, window sums and wideband power, symbol sum and
// false-lock detector, with the control, phase-lock, symbol and window RAMs.
//
// Function: the epoch taken at offset t = 0 (registered by acg_lock) is processed at fixed
// offsets: control at t = 1..3 (RAM read t = 0, write t = 3), prompt t = 1..2, phase lock
// t = 3..9 (multiplier A at t = 3..6), window t = 4..8 (history RAM lane 0 written at t = 4),
// symbol and false lock t = 4..9. A value registered at offset t is read at t+1 .. t+4 only
// (one epoch per four-cycle frame).
// Latency: fixed; results at the offsets given on the output ports.
// Handshakes: none. Every RAM is read and written once per frame at its own offsets; the
// in-flight interlock of acg_lock keeps the epochs in the pipeline on distinct channels. A
// register command reads the control and phase-lock RAMs only while the pipeline is empty.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lock_front #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned ChanWidth = $clog2(NC),
  localparam int unsigned HistWords = NC * acg_lock_pkg::LenMax,
  localparam int unsigned HistAddrWidth = $clog2(HistWords),
  localparam int unsigned NumOffsets = acg_lock_pkg::NumOffsets
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset
  // Schedule
  input logic [NumOffsets-1:0] vld_i,  // an epoch at offset t
  // Intake (offset 0: chan comb; the rest registered at 0)
  input logic [ChanWidth-1:0] intake_chan_i,  // channel at t = 0
  input logic [ChanWidth-1:0] chan_i,  // channel, from t = 1
  input acg_pkg::chan_gen_t gen_i,  // run generation
  input logic eidx0_i,  // epoch_idx = 0
  input logic signed [31:0] acc_i_i,  // prompt accumulators
  input logic signed [31:0] acc_q_i,
  input acg_lock_pkg::lock_par_t par_i,  // channel parameters
  input logic en_i,  // channel enabled
  input logic mark_i,  // marked for restart
  input acg_lock_pkg::lock_glob_t glob_i,  // global parameters
  // Bit-sync state read at t = 0 (search RAM output, t = 1..4)
  input logic sr_sync_i,
  input logic [4:0] sr_edge_i,
  // History RAM (shared with acg_lock_srch through acg_lock)
  output logic hist_rd_o,  // read at t = 3
  output logic [HistAddrWidth-1:0] hist_rd_addr_o,
  input acg_lock_pkg::lock_hist_t hist_rd_data_i,  // t = 4..7
  output logic hist_wr_o,  // lane 0 write, t = 4
  output logic [HistAddrWidth-1:0] hist_wr_addr_o,
  output acg_lock_pkg::lock_hist_t hist_wr_data_o,
  // Results
  output logic rst_o,  // restart epoch (t 2..5)
  output logic en_o,  // enabled (t 2..5)
  output logic [HistAddrWidth-1:0] haddr_o,  // bin word (t 3..6)
  output logic srch_on_o,  // bins updated (t 3..6)
  output logic first_round_o,  // k < 2L (t 3..6)
  output logic round_start_o,  // h = 0 (t 3..6)
  output logic round_end_o,  // h = L-1 (t 3..6)
  output logic [4:0] bin_idx_o,  // h (t 3..6)
  output logic sync_b_o,  // sync before (t 3..6)
  output logic [4:0] edge_b_o,  // edge before (t 3..6)
  output logic blk_end_o,  // block end (t 3..6)
  output logic sym_end_o,  // symbol end (t 7..10)
  output logic sym_valid_o,  // full symbol (t 7..10)
  output logic res_en_o,  // enabled (t 7..10)
  output logic signed [acg_lock_pkg::SumWidth-1:0] si_o,  // SI (t 6..9)
  output logic signed [acg_lock_pkg::SumWidth-1:0] sq_o,  // SQ (t 6..9)
  output logic [acg_lock_pkg::WideWidth-1:0] w_o,  // W (t 8..11)
  output logic sym_bit_o,  // SS < 0 of a full symbol (t 7..10)
  output logic signed [acg_pkg::SymSoftWidth-1:0] sym_soft_o,  // (t 7..10)
  output logic opt_o,  // opt' (t 10..13)
  output logic pess_o,  // pess' (t 10..13)
  output logic false_lock_o,  // (t 10..13)
  output logic fll_corr_o,  // (t 10..13)
  output logic corr_pos_o,  // fa > 0 (t 10..13)
  // Register command read (pipeline empty)
  input logic cmd_rd_i,  // read the channel
  input logic [ChanWidth-1:0] cmd_chan_i,
  output acg_lock_pkg::lock_ct_t cmd_ct_o,  // next cycle
  output acg_lock_pkg::lock_pl_t cmd_pl_o
);

  import acg_lock_pkg::*;

  localparam int unsigned T0 = 0;
  localparam int unsigned T1 = 1;
  localparam int unsigned T2 = 2;
  localparam int unsigned T3 = 3;
  localparam int unsigned T4 = 4;
  localparam int unsigned T5 = 5;
  localparam int unsigned T6 = 6;
  localparam int unsigned T7 = 7;
  localparam int unsigned T8 = 8;
  localparam int unsigned T9 = 9;
  localparam logic [EpochCntWidth-1:0] EpochCntMax = '1;
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned ProdAWidth = MulAWidthA + MulAWidthB;

  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [HistAddrWidth-1:0] haddr_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [EpochCntWidth-1:0] ecnt_t;
  typedef logic signed [PromptWidth-1:0] prompt_t;
  typedef logic signed [MagWidth-1:0] mag_t;
  typedef logic signed [ProdAWidth-1:0] proda_t;

  // Saturation of a shifted 32-bit accumulator to 16 bits.
  function automatic prompt_t sat_prompt(logic signed [31:0] value);
    prompt_t result;
    if (value > 32'sd32767) begin
      result = 16'sh7FFF;
    end else if (value < -32'sd32768) begin
      result = 16'sh8000;
    end else begin
      result = prompt_t'(value);
    end
    return result;
  endfunction

  // bitlen(L - 1): the right shift of the symbol soft value.
  function automatic logic [2:0] soft_shift(len_t len_m1);
    logic [2:0] result;
    result = '0;
    for (int unsigned b = 0; b < LenWidth; b++) begin
      if (len_m1[b]) begin
        result = 3'(b + 1);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control RAM (read at t = 0, written at t = 3) and the parameters of the epoch
  // ---------------------------------------------------------------------------------------------
  logic     ct_rd;
  chan_t    ct_rd_addr;
  lock_ct_t ct_rd_data;
  logic     ct_wr;
  lock_ct_t ct_wr_data;

  always_comb begin : ct_read_port
    ct_rd      = vld_i[T0] || cmd_rd_i;
    ct_rd_addr = cmd_rd_i ? cmd_chan_i : intake_chan_i;
  end

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_ct_t))
  ) u_ct_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (ct_rd),
    .rd_addr_i(ct_rd_addr),
    .rd_data_o(ct_rd_data),
    .wr_req_i (ct_wr),
    .wr_addr_i(chan_i),
    .wr_data_i(ct_wr_data),
    .wr_mask_i(1'b1)
  );

  assign cmd_ct_o = ct_rd_data;

  // ---------------------------------------------------------------------------------------------
  // t = 1: restart decision, prompt shift, derived lengths
  // ---------------------------------------------------------------------------------------------
  logic               rst1_d;
  logic               rst1_q;
  logic               en1_q;
  logic signed [31:0] ish1_d;
  logic signed [31:0] ish1_q;
  logic signed [31:0] qsh1_d;
  logic signed [31:0] qsh1_q;
  len_t               lm1_d;
  len_t               lm1_q;
  len_t               mm1_d;
  len_t               mm1_q;
  logic        [ 2:0] sshift1_d;
  logic        [ 2:0] sshift1_q;
  haddr_t             cbase1_d;
  haddr_t             cbase1_q;
  lock_par_t          par1_q;
  logic               eidx1_q;

  always_comb begin : stage_t1
    rst1_d    = mark_i || eidx0_i || (gen_i != ct_rd_data.gen);
    ish1_d    = acc_i_i >>> par_i.ps;
    qsh1_d    = acc_q_i >>> par_i.ps;
    lm1_d     = par_i.sym_len - len_t'(1);
    mm1_d     = par_i.win - len_t'(1);
    sshift1_d = soft_shift(par_i.sym_len - len_t'(1));
    cbase1_d  = (haddr_t'(chan_i) << 4) + (haddr_t'(chan_i) << 2);
  end

  `ACG_FFLNR(rst1_q, rst1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(en1_q, en_i, vld_i[T1], clk_i)
  `ACG_FFLNR(ish1_q, ish1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(qsh1_q, qsh1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(lm1_q, lm1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(mm1_q, mm1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(sshift1_q, sshift1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(cbase1_q, cbase1_d, vld_i[T1], clk_i)
  `ACG_FFLNR(par1_q, par_i, vld_i[T1], clk_i)
  `ACG_FFLNR(eidx1_q, eidx0_i, vld_i[T1], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 2: prompt saturation, symbol timing, block counter, next control values
  // ---------------------------------------------------------------------------------------------
  prompt_t  ip2_d;
  prompt_t  ip2_q;
  prompt_t  qp2_d;
  prompt_t  qp2_q;
  lock_ct_t ctl_b;
  logic     sync_b;
  len_t     edge_b;
  logic     mode_search;
  logic     mode_code;
  logic     sym_end2_d;
  logic     sym_valid2_d;
  logic     blk_end2_d;
  logic     srch_on2_d;
  logic     first_round2_d;
  logic     round_start2_d;
  logic     round_end2_d;
  logic     win_full2_d;
  logic     bc_zero2_d;
  logic     active2_d;
  haddr_t   haddr2_d;
  lock_ct_t ct_next;

  always_comb begin : stage_t2_control
    mode_search = (par1_q.mode == LockModeSearch);
    mode_code   = (par1_q.mode == LockModeCode);
    ctl_b       = ct_rd_data;
    sync_b      = sr_sync_i && (mode_search || mode_code);
    edge_b      = sr_edge_i;
    if (rst1_q) begin
      ctl_b    = '0;
      ctl_b.sp = mode_code ? par1_q.sym_ofs : '0;
      sync_b   = mode_code && eidx1_q;
      edge_b   = '0;
    end
    ctl_b.gen  = gen_i;
    sym_end2_d = 1'b0;
    if (mode_search) begin
      sym_end2_d = sync_b && (ctl_b.hp == edge_b);
    end else if (mode_code) begin
      sym_end2_d = sync_b && (ctl_b.sp == lm1_q);
    end
    sym_valid2_d   = sym_end2_d && (ctl_b.sc == ecnt_t'(lm1_q));
    blk_end2_d     = (ctl_b.bc == mm1_q);
    win_full2_d    = (ctl_b.k >= ecnt_t'(par1_q.win));
    srch_on2_d     = mode_search && (ctl_b.k >= ecnt_t'(par1_q.sym_len));
    first_round2_d = (ctl_b.k < ecnt_t'({par1_q.sym_len, 1'b0}));
    round_start2_d = (ctl_b.hp == '0);
    round_end2_d   = (ctl_b.hp == lm1_q);
    bc_zero2_d     = (ctl_b.bc == '0);
    active2_d      = par1_q.fl_en && sync_b;
    haddr2_d       = cbase1_q + haddr_t'(ctl_b.hp);
  end

  always_comb begin : stage_t2_next
    ct_next    = ctl_b;
    ct_next.hp = (ctl_b.hp == mm1_q) ? '0 : ctl_b.hp + len_t'(1);
    ct_next.k  = (ctl_b.k == EpochCntMax) ? ctl_b.k : ctl_b.k + ecnt_t'(1);
    ct_next.bc = (blk_end2_d || sym_end2_d) ? '0 : ctl_b.bc + len_t'(1);
    ct_next.sp = '0;
    ct_next.sc = '0;
    if (sync_b && !sym_end2_d) begin
      ct_next.sp = ctl_b.sp + len_t'(1);
      ct_next.sc = (ctl_b.sc == EpochCntMax) ? ctl_b.sc : ctl_b.sc + ecnt_t'(1);
    end
  end

  always_comb begin : stage_t2_prompt
    ip2_d = sat_prompt(ish1_q);
    qp2_d = sat_prompt(qsh1_q);
  end

  logic           rst2_q;
  logic           en2_q;
  logic           sync2_q;
  len_t           edge2_q;
  logic           sym_end2_q;
  logic           sym_valid2_q;
  logic           blk_end2_q;
  logic           srch_on2_q;
  logic           first_round2_q;
  logic           round_start2_q;
  logic           round_end2_q;
  logic           win_full2_q;
  logic           bc_zero2_q;
  logic           active2_q;
  logic           first_sym2_q;
  len_t           bin2_q;
  haddr_t         haddr2_q;
  lock_ct_t       ct2_q;
  logic           fl_auto2_q;
  logic     [2:0] sshift2_q;

  `ACG_FFLNR(ip2_q, ip2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(qp2_q, qp2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(rst2_q, rst1_q, vld_i[T2], clk_i)
  `ACG_FFLNR(en2_q, en1_q, vld_i[T2], clk_i)
  `ACG_FFLNR(sync2_q, sync_b, vld_i[T2], clk_i)
  `ACG_FFLNR(edge2_q, edge_b, vld_i[T2], clk_i)
  `ACG_FFLNR(sym_end2_q, sym_end2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(sym_valid2_q, sym_valid2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(blk_end2_q, blk_end2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(srch_on2_q, srch_on2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(first_round2_q, first_round2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(round_start2_q, round_start2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(round_end2_q, round_end2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(win_full2_q, win_full2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(bc_zero2_q, bc_zero2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(active2_q, active2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(first_sym2_q, ctl_b.sc == '0, vld_i[T2], clk_i)
  `ACG_FFLNR(bin2_q, ctl_b.hp, vld_i[T2], clk_i)
  `ACG_FFLNR(haddr2_q, haddr2_d, vld_i[T2], clk_i)
  `ACG_FFLNR(ct2_q, ct_next, vld_i[T2], clk_i)
  `ACG_FFLNR(fl_auto2_q, par1_q.fl_auto, vld_i[T2], clk_i)
  `ACG_FFLNR(sshift2_q, sshift1_q, vld_i[T2], clk_i)

  // The control word is written at t = 3 for an enabled channel.
  always_comb begin : ct_write_port
    ct_wr      = vld_i[T3] && en2_q;
    ct_wr_data = ct2_q;
  end

  assign rst_o         = rst2_q;
  assign en_o          = en2_q;
  assign haddr_o       = haddr2_q;
  assign srch_on_o     = srch_on2_q;
  assign first_round_o = first_round2_q;
  assign round_start_o = round_start2_q;
  assign round_end_o   = round_end2_q;
  assign bin_idx_o     = bin2_q;
  assign sync_b_o      = sync2_q;
  assign edge_b_o      = edge2_q;
  assign blk_end_o     = blk_end2_q;

  // ---------------------------------------------------------------------------------------------
  // Phase-lock, symbol and window RAMs: read at t = 3, written at t = 9, 9 and 8
  // ---------------------------------------------------------------------------------------------
  logic     st_rd;
  chan_t    st_rd_addr;
  lock_pl_t pl_rd_data;
  lock_sy_t sy_rd_data;
  lock_cw_t cw_rd_data;
  logic     pl_wr;
  lock_pl_t pl_wr_data;
  logic     sy_wr;
  lock_sy_t sy_wr_data;
  logic     cw_wr;
  lock_cw_t cw_wr_data;
  chan_t    chan4_q;
  chan_t    chan8_q;

  always_comb begin : state_read_port
    st_rd      = vld_i[T3] || cmd_rd_i;
    st_rd_addr = cmd_rd_i ? cmd_chan_i : chan_i;
  end

  `ACG_FFLNR(chan4_q, chan_i, vld_i[T4], clk_i)
  `ACG_FFLNR(chan8_q, chan4_q, vld_i[T8], clk_i)

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_pl_t))
  ) u_pl_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (st_rd),
    .rd_addr_i(st_rd_addr),
    .rd_data_o(pl_rd_data),
    .wr_req_i (pl_wr),
    .wr_addr_i(chan8_q),
    .wr_data_i(pl_wr_data),
    .wr_mask_i(1'b1)
  );

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_sy_t))
  ) u_sy_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (vld_i[T3]),
    .rd_addr_i(chan_i),
    .rd_data_o(sy_rd_data),
    .wr_req_i (sy_wr),
    .wr_addr_i(chan8_q),
    .wr_data_i(sy_wr_data),
    .wr_mask_i(1'b1)
  );

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_cw_t))
  ) u_cw_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (vld_i[T3]),
    .rd_addr_i(chan_i),
    .rd_data_o(cw_rd_data),
    .wr_req_i (cw_wr),
    .wr_addr_i(chan4_q),
    .wr_data_i(cw_wr_data),
    .wr_mask_i(1'b1)
  );

  assign cmd_pl_o = pl_rd_data;

  // Restart values replace the stored words (valid t = 4..7).
  lock_pl_t pl_b;
  lock_sy_t sy_b;
  lock_cw_t cw_b;
  logic     rst5_q;

  `ACG_FFLNR(rst5_q, rst2_q, vld_i[T5], clk_i)

  always_comb begin : state_before
    pl_b = pl_rd_data;
    sy_b = sy_rd_data;
    cw_b = cw_rd_data;
    // The words belong to the one epoch at t = 4..7; its restart flag is rst2_q up to t = 6
    // and rst5_q at t = 7 (rst2_q then holds the next epoch's).
    if (vld_i[T7] ? rst5_q : rst2_q) begin
      pl_b = '0;
      sy_b = '0;
      cw_b = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // t = 3: magnitudes, Costas error, K2 |Ip| (multiplier A, first use); history read
  // ---------------------------------------------------------------------------------------------
  logic        [  MagWidth-1:0] aip3_d;
  logic        [  MagWidth-1:0] aip3_q;
  logic        [  MagWidth-1:0] aqp3_d;
  logic        [  MagWidth-1:0] aqp3_q;
  logic signed [MulAWidthA-1:0] mula_a;
  logic signed [MulAWidthB-1:0] mula_b;
  proda_t                       mula_p;
  proda_t                       ma3_q;
  proda_t                       ma4_q;
  proda_t                       ma5_q;
  proda_t                       ma6_q;

  always_comb begin : stage_t3
    aip3_d = (ip2_q < 0) ? MagWidth'(-mag_t'(ip2_q)) : MagWidth'(ip2_q);
    aqp3_d = (qp2_q < 0) ? MagWidth'(-mag_t'(qp2_q)) : MagWidth'(qp2_q);
  end

  `ACG_FFLNR(aip3_q, aip3_d, vld_i[T3], clk_i)
  `ACG_FFLNR(aqp3_q, aqp3_d, vld_i[T3], clk_i)

  assign hist_rd_o      = vld_i[T3];
  assign hist_rd_addr_o = haddr2_q;

  // Multiplier A: t = 3 K2 Ip, t = 4 Ip Ip, t = 5 Qp Qp, t = 6 K1 (16 Dp - F).
  logic signed [MulAWidthB-1:0] x5_q;

  always_comb begin : mul_a_operands
    mula_a = '0;
    mula_b = '0;
    if (vld_i[T3]) begin
      mula_a = $signed({1'b0, glob_i.k2});
      mula_b = MulAWidthB'(ip2_q);
    end else if (vld_i[T4]) begin
      mula_a = MulAWidthA'(ip2_q);
      mula_b = MulAWidthB'(ip2_q);
    end else if (vld_i[T5]) begin
      mula_a = MulAWidthA'(qp2_q);
      mula_b = MulAWidthB'(qp2_q);
    end else if (vld_i[T6]) begin
      mula_a = $signed({1'b0, glob_i.k1});
      mula_b = x5_q;
    end
    mula_p = proda_t'(mula_a) * proda_t'(mula_b);
  end

  `ACG_FFLNR(ma3_q, mula_p, vld_i[T3], clk_i)
  `ACG_FFLNR(ma4_q, mula_p, vld_i[T4], clk_i)
  `ACG_FFLNR(ma5_q, mula_p, vld_i[T5], clk_i)
  `ACG_FFLNR(ma6_q, mula_p, vld_i[T6], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 4: |K2 Ip|, 16 |Qp| + F, window differences, symbol sum, drift step; history write
  // ---------------------------------------------------------------------------------------------
  logic        [          31:0] ak2_d;
  logic        [          31:0] ak2_q;
  logic signed [MulAWidthB-1:0] y4_d;
  logic signed [MulAWidthB-1:0] y4_q;
  logic signed [ PromptWidth:0] di4_d;
  logic signed [ PromptWidth:0] di4_q;
  logic signed [ PromptWidth:0] dq4_d;
  logic signed [ PromptWidth:0] dq4_q;
  logic signed [  SymWidth-1:0] ss4_d;
  logic signed [  SymWidth-1:0] ss4_q;
  logic signed [ PromptWidth:0] qd4_d;
  logic signed [ PromptWidth:0] qd4_q;
  prompt_t                      qf4_d;
  prompt_t                      qf4_q;

  always_comb begin : stage_t4
    ak2_d = (ma3_q < 0) ? 32'(-ma3_q) : 32'(ma3_q);
    y4_d  = $signed({1'b0, aqp3_q, 4'b0}) + MulAWidthB'(pl_b.f);
    di4_d = (PromptWidth + 1)'(ip2_q) - (win_full2_q ? (PromptWidth + 1)'(hist_rd_data_i.hi) : '0);
    dq4_d = (PromptWidth + 1)'(qp2_q) - (win_full2_q ? (PromptWidth + 1)'(hist_rd_data_i.hq) : '0);
    ss4_d = sync2_q ? sy_b.ss + SymWidth'(ip2_q) : '0;
    qf4_d = first_sym2_q ? qp2_q : sy_b.q_first;
    qd4_d = (PromptWidth + 1)'(qp2_q) - (PromptWidth + 1)'(qf4_d);
  end

  `ACG_FFLNR(ak2_q, ak2_d, vld_i[T4], clk_i)
  `ACG_FFLNR(y4_q, y4_d, vld_i[T4], clk_i)
  `ACG_FFLNR(di4_q, di4_d, vld_i[T4], clk_i)
  `ACG_FFLNR(dq4_q, dq4_d, vld_i[T4], clk_i)
  `ACG_FFLNR(ss4_q, ss4_d, vld_i[T4], clk_i)
  `ACG_FFLNR(qd4_q, qd4_d, vld_i[T4], clk_i)
  `ACG_FFLNR(qf4_q, qf4_d, vld_i[T4], clk_i)

  always_comb begin : hist_write_port
    hist_wr_o         = vld_i[T4] && en2_q;
    hist_wr_addr_o    = haddr2_q;
    hist_wr_data_o    = '0;
    hist_wr_data_o.hi = ip2_q;
    hist_wr_data_o.hq = qp2_q;
  end

  // ---------------------------------------------------------------------------------------------
  // t = 5: 16 Dp - F, window sums, drift sum, symbol magnitude and soft shift
  // ---------------------------------------------------------------------------------------------
  logic signed [ MulAWidthB-1:0] x5_d;
  logic signed [   SumWidth-1:0] si5_d;
  logic signed [   SumWidth-1:0] si5_q;
  logic signed [   SumWidth-1:0] sq5_d;
  logic signed [   SumWidth-1:0] sq5_q;
  logic signed [PromptWidth+1:0] drift5_d;
  logic signed [PromptWidth+1:0] drift5_q;
  logic        [   SymWidth-1:0] ssabs5_d;
  logic        [   SymWidth-1:0] ssabs5_q;
  logic signed [   SymWidth-1:0] ssn5_d;
  logic signed [   SymWidth-1:0] ssn5_q;
  logic signed [   SymWidth-1:0] sh5_d;
  logic signed [   SymWidth-1:0] sh5_q;
  logic                          sbit5_q;

  always_comb begin : stage_t5
    x5_d     = MulAWidthB'($signed({1'b0, ak2_q[31:16], 4'b0})) - y4_q;
    si5_d    = cw_b.si + SumWidth'(di4_q);
    sq5_d    = cw_b.sq + SumWidth'(dq4_q);
    drift5_d = (ss4_q < 0) ? -(PromptWidth + 2)'(qd4_q) : (PromptWidth + 2)'(qd4_q);
    ssabs5_d = (ss4_q < 0) ? -ss4_q : ss4_q;
    ssn5_d   = sym_end2_q ? '0 : ss4_q;
    sh5_d    = ss4_q >>> sshift2_q;
  end

  `ACG_FFLNR(x5_q, x5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(si5_q, si5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(sq5_q, sq5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(drift5_q, drift5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(ssabs5_q, ssabs5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(ssn5_q, ssn5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(sh5_q, sh5_d, vld_i[T5], clk_i)
  `ACG_FFLNR(sbit5_q, ss4_q < 0, vld_i[T5], clk_i)

  assign si_o = si5_q;
  assign sq_o = sq5_q;

  // ---------------------------------------------------------------------------------------------
  // t = 6: wideband power, reference sum and count, |fa|, soft value
  // ---------------------------------------------------------------------------------------------
  logic        [             PowWidth-1:0] p6_d;
  logic        [             PowWidth-1:0] p6_q;
  logic        [             RefWidth-1:0] fr6_d;
  logic        [             RefWidth-1:0] fr6_q;
  logic        [            StabWidth-1:0] fn6_d;
  logic        [            StabWidth-1:0] fn6_q;
  logic signed [           DriftWidth-1:0] fa6_d;
  logic signed [           DriftWidth-1:0] fa6_q;
  logic signed [acg_pkg::SymSoftWidth-1:0] soft6_d;
  logic signed [acg_pkg::SymSoftWidth-1:0] soft6_q;
  logic                                    count_sym;
  logic                                    bc_zero6_q;

  always_comb begin : stage_t6
    count_sym = active2_q && sym_valid2_q;
    p6_d      = PowWidth'(ma4_q) + PowWidth'(ma5_q);
    fr6_d     = sy_b.fr + (count_sym ? RefWidth'(ssabs5_q) : '0);
    fn6_d     = sy_b.fn + (count_sym ? StabWidth'(1) : '0);
    fa6_d     = sy_b.fa + (count_sym ? DriftWidth'(drift5_q) : '0);
    soft6_d   = '0;
    if (sym_valid2_q) begin
      if (sh5_q > SymWidth'(32767)) begin
        soft6_d = 16'sh7FFF;
      end else if (sh5_q < -SymWidth'(32768)) begin
        soft6_d = 16'sh8000;
      end else begin
        soft6_d = acg_pkg::SymSoftWidth'(sh5_q);
      end
    end
  end

  `ACG_FFLNR(p6_q, p6_d, vld_i[T6], clk_i)
  `ACG_FFLNR(fr6_q, fr6_d, vld_i[T6], clk_i)
  `ACG_FFLNR(fn6_q, fn6_d, vld_i[T6], clk_i)
  `ACG_FFLNR(fa6_q, fa6_d, vld_i[T6], clk_i)
  `ACG_FFLNR(soft6_q, soft6_d, vld_i[T6], clk_i)
  `ACG_FFLNR(bc_zero6_q, bc_zero2_q, vld_i[T6], clk_i)

  assign sym_soft_o = soft6_q;

  // ---------------------------------------------------------------------------------------------
  // t = 7: filter update, counter increments, wideband sum, false-lock threshold
  // ---------------------------------------------------------------------------------------------
  logic signed [ FiltWidth-1:0] f7_d;
  logic signed [ FiltWidth-1:0] f7_q;
  logic        [CountWidth-1:0] pcinc7_d;
  logic        [CountWidth-1:0] pcinc7_q;
  logic        [CountWidth-1:0] ocinc7_d;
  logic        [CountWidth-1:0] ocinc7_q;
  logic                         optb7_q;
  logic        [ WideWidth-1:0] w7_d;
  logic        [ WideWidth-1:0] w7_q;
  logic        [  RefWidth-1:0] flthr7_d;
  logic        [  RefWidth-1:0] flthr7_q;
  logic                         fnge7_d;
  logic                         fnge7_q;
  logic        [DriftWidth-1:0] faabs7_q;
  prompt_t                      qf8_q;
  logic                         flb7_q;
  logic        [ StabWidth-1:0] nfl_min;

  always_comb begin : stage_t7
    f7_d     = pl_b.f + FiltWidth'(ma6_q >>> 16);
    pcinc7_d = (pl_b.pc == CountMax) ? pl_b.pc : pl_b.pc + CountWidth'(1);
    ocinc7_d = (pl_b.oc == CountMax) ? pl_b.oc : pl_b.oc + CountWidth'(1);
    w7_d     = (bc_zero6_q ? '0 : cw_b.w) + WideWidth'(p6_q);
    flthr7_d = fr6_q >> glob_i.fl_shift;
    nfl_min  = (glob_i.nfl == '0) ? StabWidth'(1) : glob_i.nfl;
    fnge7_d  = (fn6_q >= nfl_min);
  end

  `ACG_FFLNR(f7_q, f7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(pcinc7_q, pcinc7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(ocinc7_q, ocinc7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(optb7_q, pl_b.opt, vld_i[T7], clk_i)
  `ACG_FFLNR(w7_q, w7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(flthr7_q, flthr7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(fnge7_q, fnge7_d, vld_i[T7], clk_i)
  `ACG_FFLNR(faabs7_q, (fa6_q < 0) ? -fa6_q : fa6_q, vld_i[T7], clk_i)
  `ACG_FFLNR(flb7_q, sy_b.false_lock, vld_i[T7], clk_i)

  assign w_o = w7_q;

  // ---------------------------------------------------------------------------------------------
  // t = 8: lock test and counters, false-lock decision; window RAM write
  // ---------------------------------------------------------------------------------------------
  logic                  good8_d;
  logic                  good8_q;
  logic [CountWidth-1:0] pc8_q;
  logic [CountWidth-1:0] oc8_q;
  logic                  det8_q;
  logic                  en8_q;
  logic                  sym_end8_q;
  logic                  sym_valid8_q;
  logic                  active8_q;
  logic                  fl_auto8_q;
  logic                  sbit8_q;

  assign good8_d = (f7_q > 0);

  `ACG_FFLNR(good8_q, good8_d, vld_i[T8], clk_i)
  `ACG_FFLNR(pc8_q, good8_d ? pcinc7_q : '0, vld_i[T8], clk_i)
  `ACG_FFLNR(oc8_q, good8_d ? '0 : ocinc7_q, vld_i[T8], clk_i)
  `ACG_FFLNR(det8_q, (fr6_q != '0) && (RefWidth'(faabs7_q) >= flthr7_q), vld_i[T8], clk_i)
  `ACG_FFLNR(qf8_q, qf4_q, vld_i[T8], clk_i)
  `ACG_FFLNR(en8_q, en2_q, vld_i[T6], clk_i)
  `ACG_FFLNR(sym_end8_q, sym_end2_q, vld_i[T6], clk_i)
  `ACG_FFLNR(sym_valid8_q, sym_valid2_q, vld_i[T6], clk_i)
  `ACG_FFLNR(active8_q, active2_q, vld_i[T6], clk_i)
  `ACG_FFLNR(fl_auto8_q, fl_auto2_q, vld_i[T6], clk_i)
  `ACG_FFLNR(sbit8_q, sbit5_q && sym_valid2_q, vld_i[T6], clk_i)

  // The symbol results and the enable of the epoch for the result assembly (t = 7..10).
  assign sym_end_o   = sym_end8_q;
  assign sym_valid_o = sym_valid8_q;
  assign sym_bit_o   = sbit8_q;
  assign res_en_o    = en8_q;

  always_comb begin : cw_write_port
    cw_wr         = vld_i[T8] && en8_q;
    cw_wr_data.si = si5_q;
    cw_wr_data.sq = sq5_q;
    cw_wr_data.w  = w7_q;
  end

  // ---------------------------------------------------------------------------------------------
  // t = 9: lock states, false-lock period end; phase-lock and symbol RAM writes
  // ---------------------------------------------------------------------------------------------
  logic pess9_d;
  logic opt9_d;
  logic period_end9;
  logic clear9;
  logic fl9_d;
  logic fllc9_d;
  logic opt9_q;
  logic pess9_q;
  logic fl9_q;
  logic fllc9_q;
  logic fpos9_q;

  always_comb begin : stage_t9
    pess9_d     = good8_q && (pc8_q >= glob_i.lp);
    opt9_d      = good8_q || (optb7_q && (oc8_q < glob_i.lo));
    period_end9 = active8_q && sym_end8_q && sym_valid8_q && fnge7_q;
    clear9      = !active8_q || (sym_end8_q && (!sym_valid8_q || period_end9));
    fl9_d       = active8_q && (period_end9 ? det8_q : flb7_q);
    fllc9_d     = period_end9 && det8_q && fl_auto8_q;
  end

  always_comb begin : pl_sy_write_ports
    pl_wr                 = vld_i[T9] && en8_q;
    pl_wr_data.f          = f7_q;
    pl_wr_data.pc         = pc8_q;
    pl_wr_data.oc         = oc8_q;
    pl_wr_data.opt        = opt9_d;
    pl_wr_data.pess       = pess9_d;
    sy_wr                 = vld_i[T9] && en8_q;
    sy_wr_data.ss         = ssn5_q;
    sy_wr_data.fa         = clear9 ? '0 : fa6_q;
    sy_wr_data.fr         = clear9 ? '0 : fr6_q;
    sy_wr_data.fn         = clear9 ? '0 : fn6_q;
    sy_wr_data.q_first    = qf8_q;
    sy_wr_data.false_lock = fl9_d;
  end

  `ACG_FFLNR(opt9_q, opt9_d, vld_i[T9], clk_i)
  `ACG_FFLNR(pess9_q, pess9_d, vld_i[T9], clk_i)
  `ACG_FFLNR(fl9_q, fl9_d, vld_i[T9], clk_i)
  `ACG_FFLNR(fllc9_q, fllc9_d, vld_i[T9], clk_i)
  `ACG_FFLNR(fpos9_q, fa6_q > 0, vld_i[T9], clk_i)

  assign opt_o        = opt9_q;
  assign pess_o       = pess9_q;
  assign false_lock_o = fl9_q;
  assign fll_corr_o   = fllc9_q;
  assign corr_pos_o   = fpos9_q;

  // Bits this module does not read: other modules' global parameters, the bin lane of the
  // history word, parameter fields used at t = 1 only, the sign bits of non-negative products
  // and the fraction of K2 |Ip|.
  logic unused_bits;

  assign unused_bits = ^{glob_i, hist_rd_data_i.bin, par1_q, pl_b.pess, aip3_q, ma4_q[38:32],
                         ma5_q[38:32], ak2_q[15:0]};

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_offsets, NumOffsets > T9)

`ifdef ACG_ASSERTIONS_ENABLED
  // One epoch per frame: two offsets four apart never hold epochs of one residue at once
  // except four cycles apart, so the multiplier sees at most one operand set per cycle.
  `ACG_ASSERT(mul_a_one_user, $onehot0(vld_i[T6:T3]), clk_i, rst_ni)
  `ACG_ASSERT(cmd_read_idle, cmd_rd_i |-> (vld_i == '0), clk_i, rst_ni)
  `ACG_ASSERT(prompt_known, vld_i[T2] |-> !$isunknown({ish1_q, qsh1_q}), clk_i, rst_ni)
  `ACG_ASSERT(write_known, (pl_wr || sy_wr || cw_wr || ct_wr) |-> !$isunknown(chan8_q), clk_i,
              rst_ni)
`endif

endmodule
