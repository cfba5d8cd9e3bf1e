// Filter of the tracking-loop engine (doc/units/loop.rst, "Carrier filter" to "Update
// written"): discriminators from the prompt angle, the predictive carrier filter across the
// two-boundary delay, the code filter, the NCO words with aiding, override and hold updates,
// and the state written back. Two shared multipliers (acg_loop_mul) carry every product.
//
// Schedule (offsets from the claim, acg_loop_pkg): the record entry's side fields are read at
// TSideARd, context word 1 at TWord1Rd; discriminators and record fields at TDisc; predictions
// at TPred; innovations at TFll and TNu; corrections at TPNew .. TANew; word 1 written at
// TWord1Wr; the command and its NCO word at TV .. TFc; words 3 and 2 and the entry re-read at
// TWord3LRd, TWord2LRd, TSideBRd; code aiding TKaHiIssue .. TKa; the update and word 2 at TPush.
// Multiplier A issues at offsets 20, 23 .. 27, 29, 30 and multiplier B at 28, 30, 34, 37, 41,
// 43: one product each per offset modulo 8. A register is read at most 8 cycles after it is
// written; the values living longer sit in two banks indexed by the slot's parity.
// Latency: the update is pushed at TPush.
// Handshakes: none; the update queue has room (the intake reserved it).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_loop_filt #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type loop_upd_t = acg_loop_pkg::loop_upd_t,  // update to a lane
  parameter type entry_t = logic,  // record-buffer entry: side fields and epoch
  localparam int unsigned CtxWidth = acg_loop_pkg::CtxWidth,
  localparam int unsigned NumSets = acg_loop_pkg::SetsPerBand * Cfg.num_bands,
  localparam int unsigned TLast = acg_loop_pkg::TLast,
  localparam int unsigned ErrWidth = acg_loop_pkg::ErrWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset
  // Slot schedule
  input logic [TLast:0] at_i,  // offset t of a valid epoch
  input logic [acg_loop_pkg::SlotWidth-1:0] win_i,  // slot counter
  // Inputs
  input entry_t entry_i,  // record entry read
  input logic [CtxWidth-1:0] ctx_rd_data_i,  // context word read
  input logic signed [ErrWidth-1:0] th_i,  // prompt angle
  input logic signed [ErrWidth-1:0] err_code_i,  // e_d
  input acg_loop_pkg::loop_coef_set_t [NumSets-1:0] coefs_i,  // coefficient sets
  // Record fields (TDisc)
  output logic fields_valid_o,
  output acg_loop_pkg::loop_fields_t fields_o,
  // Context RAM writes (word 1 at TWord1Wr, word 2 at TPush)
  output logic ctx_wr_req_o,
  output logic [acg_loop_pkg::CtxWordBits-1:0] ctx_wr_word_o,
  output logic [CtxWidth-1:0] ctx_wr_data_o,
  // Update (TPush)
  output logic upd_push_o,  // an update
  output logic upd_release_o,  // no update
  output logic upd_lane_o,  // lane bit
  output loop_upd_t upd_o
);

  import acg_loop_pkg::*;

  localparam int unsigned SetIdxWidth = $clog2(NumSets);
  localparam int unsigned MulA = 25;
  localparam int unsigned MulB = 23;
  localparam int unsigned MulRes = 64;
  localparam int unsigned ShWidth = 7;
  localparam int unsigned CodeSumWidth = 37;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [WideWidth+1:0] ext_t;  // exact sums of a 48-bit and a 46-bit value
  typedef logic signed [ErrWidth-1:0] err_t;
  typedef logic signed [MulA-1:0] mul_a_t;
  typedef logic signed [MulB-1:0] mul_b_t;
  typedef logic signed [ShWidth-1:0] mul_sh_t;
  typedef logic signed [MulRes-1:0] mul_res_t;
  typedef logic signed [MulRes+1:0] acc_sum_t;  // exact sum of a and two T32 terms
  typedef logic [RateWidth-1:0] word_t;
  typedef logic signed [CodeSumWidth-1:0] csum_t;

  // Half-cycle reduction h(x) = wrap_15(x) of a 2^-16-cycle angle.
  function automatic err_t half(err_t x);
    return {x[ErrWidth-2], x[ErrWidth-2:0]};
  endfunction

  // Saturation of a sum to the 48-bit state.
  function automatic wide_t sat_wide(logic signed [MulRes-1:0] x);
    if (x > mul_res_t'({1'b0, {(WideWidth - 1) {1'b1}}})) begin
      return {1'b0, {(WideWidth - 1) {1'b1}}};
    end
    if (x < -mul_res_t'({1'b0, 1'b1, {(WideWidth - 1) {1'b0}}})) begin
      return {1'b1, {(WideWidth - 1) {1'b0}}};
    end
    return x[WideWidth-1:0];
  endfunction

  // Coefficient exponent: the term's fraction bits minus the coefficient's shift.
  function automatic mul_sh_t scale_shift(logic [CoefShiftWidth-1:0] shift, int unsigned frac);
    return mul_sh_t'($signed(frac) - $signed(32'(shift)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Side fields: read A (TSideARd + 1), copied at TF3Issue and TGIssue + 1, read B at TSideBRd + 1
  // ---------------------------------------------------------------------------------------------
  // The epoch fields of the late stages (read B).
  typedef struct packed {
    loop_side_t                        side;
    logic [$bits(upd_o.chan)-1:0]      chan;
    acg_pkg::chan_gen_t                gen;
    logic [acg_pkg::EpochIdxWidth-1:0] epoch_idx;
    logic [RateWidth-1:0]              carr_rate;
    logic [RateWidth-1:0]              code_rate;
    logic [RateWidth-1:0]              carr_corr;
  } late_t;

  loop_side_t     sa;  // TSideARd + 2 .. TF3Issue
  loop_side_t     sb;  // TF3Issue + 1 .. TGIssue + 1
  loop_side_t     sc;  // TGIssue + 2 .. TSideBRd + 1
  late_t          ld_q;  // TSideBRd + 2 .. TWords
  loop_side_t     sd;
  late_t          late_in;
  loop_coef_set_t cs_a;  // the coefficient set of each stage
  loop_coef_set_t cs_b;
  loop_coef_set_t cs_c;
  logic           unused_entry;
  logic           unused_side;

  always_comb begin : late_fields
    late_in.side      = entry_i.side;
    late_in.chan      = entry_i.le.epoch.chan;
    late_in.gen       = entry_i.le.epoch.gen;
    late_in.epoch_idx = entry_i.le.epoch.epoch_idx;
    late_in.carr_rate = entry_i.le.epoch.carr_rate;
    late_in.code_rate = entry_i.le.epoch.code_rate;
    late_in.carr_corr = entry_i.le.lock.carr_corr;
  end

  `ACG_FFLNR(sa, entry_i.side, at_i[TSideARd+1], clk_i)
  `ACG_FFLNR(sb, sa, at_i[TF3Issue], clk_i)
  `ACG_FFLNR(sc, sb, at_i[TGIssue+1], clk_i)
  `ACG_FFLNR(ld_q, late_in, at_i[TSideBRd+1], clk_i)

  assign sd = ld_q.side;
  assign cs_a = coefs_i[sa.set[SetIdxWidth-1:0]];
  assign cs_b = coefs_i[sb.set[SetIdxWidth-1:0]];
  assign cs_c = coefs_i[sc.set[SetIdxWidth-1:0]];

  // Each stage reads the side fields it needs; the rest of the entry is the record's.
  assign unused_entry = ^entry_i;
  assign unused_side = ^{sa, sb, sc, sd};

  // ---------------------------------------------------------------------------------------------
  // Multipliers: one issue per offset modulo 8 each
  // ---------------------------------------------------------------------------------------------
  logic                         ma_valid;
  mul_a_t                       ma_a;
  mul_b_t                       ma_b;
  mul_sh_t                      ma_sh;
  mul_res_t                     ma_res;
  logic                         mb_valid;
  mul_a_t                       mb_a;
  mul_b_t                       mb_b;
  mul_sh_t                      mb_sh;
  mul_res_t                     mb_res;

  // Operand registers of later multiplications (declared before use in the issue blocks).
  err_t                         nu_q;
  err_t                         nf_q;
  wide_t                        s_cur;
  logic signed [DeltaWidth-1:0] vq_q;
  err_t                         pc_q;
  logic signed [   RateWidth:0] psum_q;  // P = HC + FC, 33 bits
  ctx_base_t                    w2l_q;
  err_t                         nu_d;
  err_t                         pc_d;
  logic signed [ RateWidth-1:0] fc_d;
  logic        [ RateWidth-1:0] bkn_d;
  loop_words_t                  alt_d;

  always_comb begin : mul_a_issue
    wide_t sq;
    sq       = s_cur >>> 16;
    ma_valid = 1'b1;
    ma_a     = '0;
    ma_b     = '0;
    ma_sh    = '0;
    case (1'b1)
      at_i[TYIssue]: begin
        ma_a = mul_a_t'(sa.d);
        ma_b = mul_b_t'($unsigned(sa.n));
      end
      at_i[TT6Issue]: begin
        ma_a  = mul_a_t'(err_code_i);
        ma_b  = mul_b_t'($unsigned(cs_a[CoefD6].mant));
        ma_sh = scale_shift(cs_a[CoefD6].shift, CodeFracBits);
      end
      at_i[TT7Issue]: begin
        ma_a  = mul_a_t'(err_code_i);
        ma_b  = mul_b_t'($unsigned(cs_a[CoefD7].mant));
        ma_sh = scale_shift(cs_a[CoefD7].shift, CodeFracBits);
      end
      at_i[TQIssue]: begin
        // sat_24 of the symbol sum in 2^-16-cycle units
        if (sq > wide_t'((1 << (DeltaWidth - 1)) - 1)) begin
          ma_a = mul_a_t'((1 << (DeltaWidth - 1)) - 1);
        end else if (sq < -wide_t'(1 << (DeltaWidth - 1))) begin
          ma_a = -mul_a_t'(1 << (DeltaWidth - 1));
        end else begin
          ma_a = mul_a_t'(sq);
        end
        ma_b  = mul_b_t'($unsigned(cs_a[CoefQ].mant));
        ma_sh = scale_shift(cs_a[CoefQ].shift, 0);
      end
      at_i[TF2Issue]: begin
        ma_a  = mul_a_t'(nf_q);
        ma_b  = mul_b_t'($unsigned(cs_a[CoefF2].mant));
        ma_sh = scale_shift(cs_a[CoefF2].shift, 16);
      end
      at_i[TF3Issue]: begin
        ma_a  = mul_a_t'(nf_q);
        ma_b  = mul_b_t'($unsigned(cs_a[CoefF3].mant));
        ma_sh = scale_shift(cs_a[CoefF3].shift, 32);
      end
      at_i[TK2Issue]: begin
        ma_a  = mul_a_t'(nu_q);
        ma_b  = mul_b_t'($unsigned(cs_b[CoefK2].mant));
        ma_sh = scale_shift(cs_b[CoefK2].shift, 16);
      end
      at_i[TK3Issue]: begin
        ma_a  = mul_a_t'(nu_q);
        ma_b  = mul_b_t'($unsigned(cs_b[CoefK3].mant));
        ma_sh = scale_shift(cs_b[CoefK3].shift, 32);
      end
      default: ma_valid = 1'b0;
    endcase
  end

  always_comb begin : mul_b_issue
    mb_valid = 1'b1;
    mb_a     = '0;
    mb_b     = '0;
    mb_sh    = '0;
    case (1'b1)
      at_i[TK1Issue]: begin
        mb_a  = mul_a_t'(nu_q);
        mb_b  = mul_b_t'($unsigned(cs_b[CoefK1].mant));
        mb_sh = scale_shift(cs_b[CoefK1].shift, 16);
      end
      at_i[TV1Issue]: begin
        mb_a = mul_a_t'(sb.d1);
        mb_b = mul_b_t'($unsigned(sb.n));
      end
      at_i[TGIssue]: begin
        mb_a  = mul_a_t'(pc_q);
        mb_b  = mul_b_t'($unsigned(cs_b[CoefG].mant));
        mb_sh = scale_shift(cs_b[CoefG].shift, 16);
      end
      at_i[TWIssue]: begin
        mb_a  = mul_a_t'(vq_q);
        mb_b  = mul_b_t'($unsigned(cs_c[CoefW].mant));
        mb_sh = scale_shift(cs_c[CoefW].shift, 0);
      end
      at_i[TKaHiIssue]: begin
        mb_a = mul_a_t'(psum_q >>> 16);
        mb_b = mul_b_t'(w2l_q.ratio);
      end
      at_i[TKaLoIssue]: begin
        mb_a = mul_a_t'($unsigned(psum_q[15:0]));
        mb_b = mul_b_t'(w2l_q.ratio);
      end
      default: mb_valid = 1'b0;
    endcase
  end

  acg_loop_mul #(
    .AWidth  (MulA),
    .BWidth  (MulB),
    .ResWidth(MulRes)
  ) u_mul_a (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(ma_valid),
    .a_i    (ma_a),
    .b_i    (ma_b),
    .shift_i(ma_sh),
    .res_o  (ma_res)
  );

  acg_loop_mul #(
    .AWidth  (MulA),
    .BWidth  (MulB),
    .ResWidth(MulRes)
  ) u_mul_b (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(mb_valid),
    .a_i    (mb_a),
    .b_i    (mb_b),
    .shift_i(mb_sh),
    .res_o  (mb_res)
  );

  // ---------------------------------------------------------------------------------------------
  // Two-bank registers of values read more than 8 cycles after they are written
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic signed [ErrWidth-1:0] thr;
    logic                       rv;
  } ref_t;

  function automatic logic bank(logic lsb, int unsigned t);
    return lsb ^ ((t / EpochCycles) % 2 == 1);
  endfunction

  logic win_lsb;
  logic unused_win;

  assign win_lsb    = win_i[0];
  assign unused_win = ^win_i[SlotWidth-1:1];

  wide_t                 ycap_q [2];
  wide_t                 s_q    [2];
  ref_t                  ref_q  [2];
  logic  [RateWidth-1:0] fk_q   [2];
  wide_t                 ycap_d;
  wide_t                 s_d;
  ref_t                  ref_d;
  logic  [RateWidth-1:0] fk_d;

  for (genvar b = 0; b < 2; b++) begin : gen_banks
    `ACG_FFLNR(ycap_q[b], ycap_d, at_i[TY] && (bank(win_lsb, TY) == b), clk_i)
    `ACG_FFLNR(s_q[b], s_d, at_i[TSum] && (bank(win_lsb, TSum) == b), clk_i)
    `ACG_FFLNR(ref_q[b], ref_d, at_i[TDisc] && (bank(win_lsb, TDisc) == b), clk_i)
    `ACG_FFLNR(fk_q[b], fk_d, at_i[TFk] && (bank(win_lsb, TFk) == b), clk_i)
  end

  assign s_cur = s_q[bank(win_lsb, TQIssue)];

  // ---------------------------------------------------------------------------------------------
  // TWord1Rd + 1: the predictor state, zero at an initialization epoch
  // ---------------------------------------------------------------------------------------------
  ctx_pred_t st_q;

  `ACG_FFLNR(st_q, sa.init ? '0 : ctx_pred_t'(ctx_rd_data_i[$bits(ctx_pred_t)-1:0]),
             at_i[TWord1Rd+1], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TDisc: discriminators, record fields, FLL reference
  // ---------------------------------------------------------------------------------------------
  err_t th2_q;
  err_t dang_q;

  always_comb begin : discriminators
    err_t dang;
    err_t e_p;
    err_t e_f;
    logic hold;
    dang           = st_q.rv ? (th_i - st_q.thr) : '0;
    e_p            = sa.pilot ? th_i : half(th_i);
    e_f            = (sa.pilot || sa.wide) ? dang : half(dang);
    hold           = sa.long_int && !sa.meas;
    fields_valid_o = at_i[TDisc];
    fields_o.pll   = hold ? '0 : e_p;
    fields_o.fll   = hold ? '0 : e_f;
    fields_o.dll   = hold ? '0 : err_code_i;
    fields_o.corr  = sa.corr;
    ref_d.thr      = (sa.meas || sa.init) ? th_i : st_q.thr;
    ref_d.rv       = (sa.meas || sa.init) ? !sa.partial : st_q.rv;
  end

  `ACG_FFLNR(th2_q, th_i, at_i[TDisc], clk_i)
  `ACG_FFLNR(dang_q, st_q.rv ? (th_i - st_q.thr) : '0, at_i[TDisc], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TY, TPred, TSum: replica advance, predictions, time update, symbol sum
  // ---------------------------------------------------------------------------------------------
  ext_t                   wmy_q;
  ext_t                   ypy_q;
  ext_t                   m_q;
  ext_t                   fp_q;
  logic  [PhaseWidth-1:0] pt_q;
  wide_t                  wt_q;
  wide_t                  a_c_q;
  err_t                   mhn_q;
  err_t                   fq_q;

  always_comb begin : advance
    wide_t y;
    y      = sa.init ? '0 : wide_t'(ma_res);
    ycap_d = y;
  end

  `ACG_FFLNR(wmy_q, ext_t'(st_q.w) - ext_t'(ycap_d), at_i[TY], clk_i)
  `ACG_FFLNR(ypy_q, ext_t'(st_q.yp) + ext_t'(ycap_d), at_i[TY], clk_i)

  always_comb begin : symbol_sum
    s_d = st_q.s;
    if (sa.init) begin
      s_d = '0;
    end else if (sa.s_start) begin
      s_d = sat_wide(mul_res_t'(m_q));
    end else if (sa.s_acc) begin
      s_d = sat_wide(mul_res_t'(st_q.s) + mul_res_t'(m_q));
    end
  end

  `ACG_FFLNR(m_q, ext_t'($signed(st_q.p)) + (wmy_q >>> 1), at_i[TPred], clk_i)
  `ACG_FFLNR(fp_q, ext_t'(st_q.w) - (ext_t'(st_q.a) >>> 17) - (ypy_q >>> 1), at_i[TPred], clk_i)
  `ACG_FFLNR(pt_q, st_q.p + wmy_q[PhaseWidth-1:0], at_i[TPred], clk_i)
  `ACG_FFLNR(wt_q, sat_wide(mul_res_t'(st_q.w) + (mul_res_t'(st_q.a) >>> 16)), at_i[TPred], clk_i)
  `ACG_FFLNR(a_c_q, st_q.a, at_i[TSum], clk_i)
  `ACG_FFLNR(mhn_q, err_t'((m_q + ext_t'(1 << 15)) >>> 16), at_i[TSum], clk_i)
  `ACG_FFLNR(fq_q, err_t'((fp_q + ext_t'(1 << 15)) >>> 16), at_i[TSum], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TFll: frequency innovation with the consecutive-quarter rule
  // ---------------------------------------------------------------------------------------------
  logic signed [QuarterBits-1:0] q_new_q;
  err_t                          nf_d;
  logic signed [QuarterBits-1:0] q_new_d;

  always_comb begin : fll_innovation
    err_t                          x;
    logic signed [QuarterBits-1:0] qx;
    logic                          fll_on;
    x      = dang_q - fq_q;
    qx     = (x >= err_t'(1 << 14)) ? 2'sd1 : ((x < -err_t'(1 << 14)) ? -2'sd1 : 2'sd0);
    fll_on = sa.meas && !sa.long_int && st_q.rv;
    nf_d   = '0;
    if (fll_on) begin
      nf_d = (sa.pilot || (sa.wide && (qx != '0) && (qx == st_q.q))) ? x : half(x);
    end
    if (sa.init) begin
      q_new_d = '0;
    end else if (!sa.meas) begin
      q_new_d = st_q.q;
    end else begin
      q_new_d = fll_on ? qx : '0;
    end
  end

  `ACG_FFLNR(nf_q, nf_d, at_i[TFll], clk_i)
  `ACG_FFLNR(q_new_q, q_new_d, at_i[TFll], clk_i)

  // ---------------------------------------------------------------------------------------------
  // Code filter: T6 at TT6Issue + 2, C' at TCode, FK at TFk
  // ---------------------------------------------------------------------------------------------
  mul_res_t                       t6_q;
  logic signed [CodeIntWidth-1:0] cn_q;
  logic signed [CodeIntWidth-1:0] cn_d;

  always_comb begin : code_filter
    logic signed [MulRes-1:0] sum;
    logic signed [MulRes-1:0] fk_full;
    sum  = mul_res_t'(st_q.c) + ma_res;
    cn_d = st_q.c;
    if (sa.init) begin
      cn_d = '0;
    end else if (sa.meas) begin
      if (sum > mul_res_t'({1'b0, {(CodeIntWidth - 1) {1'b1}}})) begin
        cn_d = {1'b0, {(CodeIntWidth - 1) {1'b1}}};
      end else if (sum < -mul_res_t'({1'b0, 1'b1, {(CodeIntWidth - 1) {1'b0}}})) begin
        cn_d = {1'b1, {(CodeIntWidth - 1) {1'b0}}};
      end else begin
        cn_d = sum[CodeIntWidth-1:0];
      end
    end
    fk_full = (mul_res_t'(st_q.c) + mul_res_t'(cn_q) + (t6_q <<< 1)) >>> (CodeFracBits + 1);
    fk_d = '0;
    if (sa.meas) begin
      if (fk_full > mul_res_t'(32'h7FFF_FFFF)) begin
        fk_d = 32'h7FFF_FFFF;
      end else if (fk_full < -mul_res_t'(33'h0_8000_0000)) begin
        fk_d = 32'h8000_0000;
      end else begin
        fk_d = fk_full[RateWidth-1:0];
      end
    end
  end

  `ACG_FFLNR(t6_q, ma_res, at_i[TT6Issue+2], clk_i)
  `ACG_FFLNR(cn_q, cn_d, at_i[TCode], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TNu: phase innovation against the predicted mean (the symbol mean in the long integration)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : phase_innovation
    err_t mh;
    err_t diff;
    mh   = sa.long_int ? err_t'(ma_res) : mhn_q;
    diff = th2_q - mh;
    nu_d = '0;
    if (sa.meas) begin
      nu_d = sa.pilot ? diff : half(diff);
    end
  end

  `ACG_FFLNR(nu_q, nu_d, at_i[TNu], clk_i)

  // ---------------------------------------------------------------------------------------------
  // Corrections TPNew .. TANew, prediction to B_{e+2} at TP2, command at TW2 .. TV
  // ---------------------------------------------------------------------------------------------
  mul_res_t                     f2_q;
  mul_res_t                     f3_q;
  logic        [PhaseWidth-1:0] pn_q;
  wide_t                        wn_q;
  wide_t                        an_q;
  wide_t                        an_d;
  logic        [PhaseWidth-1:0] p2_q;
  wide_t                        w2_q;
  logic signed [DeltaWidth-1:0] vq_d;

  `ACG_FFLNR(f2_q, ma_res, at_i[TF2Issue+2], clk_i)
  `ACG_FFLNR(f3_q, ma_res, at_i[TF3Issue+2], clk_i)
  `ACG_FFLNR(pn_q, pt_q + mb_res[PhaseWidth-1:0], at_i[TPNew], clk_i)
  `ACG_FFLNR(wn_q, sat_wide(mul_res_t'(wt_q) + ma_res + f2_q), at_i[TWNew], clk_i)

  // T32 terms reach 2^63 with a shift of 0: the sum is formed two bits wider before saturation.
  always_comb begin : accel_sum
    acc_sum_t sum;
    sum = acc_sum_t'(a_c_q) + acc_sum_t'(ma_res) + acc_sum_t'(f3_q);
    if (sum > acc_sum_t'({1'b0, {(WideWidth - 1) {1'b1}}})) begin
      an_d = {1'b0, {(WideWidth - 1) {1'b1}}};
    end else if (sum < -acc_sum_t'({1'b0, 1'b1, {(WideWidth - 1) {1'b0}}})) begin
      an_d = {1'b1, {(WideWidth - 1) {1'b0}}};
    end else begin
      an_d = sum[WideWidth-1:0];
    end
  end

  `ACG_FFLNR(an_q, an_d, at_i[TANew], clk_i)
  `ACG_FFLNR(p2_q, pn_q + wn_q[PhaseWidth-1:0] - mb_res[PhaseWidth-1:0], at_i[TP2], clk_i)
  `ACG_FFLNR(w2_q, sat_wide(mul_res_t'(wn_q) + (mul_res_t'(an_q) >>> 16)), at_i[TW2], clk_i)

  always_comb begin : phase_command
    err_t pr;
    pr   = err_t'((p2_q + 32'h0000_8000) >> 16);
    pc_d = sb.pilot ? pr : half(pr);
  end

  `ACG_FFLNR(pc_q, pc_d, at_i[TW2], clk_i)

  always_comb begin : word_command
    wide_t v;
    wide_t vs;
    v  = sat_wide(mul_res_t'(w2_q) + mb_res);
    vs = v >>> 16;
    if (vs > wide_t'((1 << (DeltaWidth - 1)) - 1)) begin
      vq_d = {1'b0, {(DeltaWidth - 1) {1'b1}}};
    end else if (vs < -wide_t'(1 << (DeltaWidth - 1))) begin
      vq_d = {1'b1, {(DeltaWidth - 1) {1'b0}}};
    end else begin
      vq_d = vs[DeltaWidth-1:0];
    end
  end

  `ACG_FFLNR(vq_q, vq_d, at_i[TV], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TWord3LRd + 1, TWord2LRd + 1: aiding, override and base words re-read
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    loop_words_t aid;
    loop_words_t ovr;
  } aid_late_t;

  ctx_aid_t  w3_in;
  aid_late_t w3l_in;
  aid_late_t w3l_q;

  assign w3_in      = ctx_aid_t'(ctx_rd_data_i[$bits(ctx_aid_t)-1:0]);
  assign w3l_in.aid = w3_in.aid;
  assign w3l_in.ovr = w3_in.ovr;

  // The pending words are the intake's (the parameter switch).
  logic unused_pending_words;

  assign unused_pending_words = ^{w3_in.pend_aid, w3_in.pend_ovr};

  `ACG_FFLNR(w3l_q, w3l_in, at_i[TWord3LRd+1], clk_i)
  `ACG_FFLNR(w2l_q, ctx_base_t'(ctx_rd_data_i[$bits(ctx_base_t)-1:0]), at_i[TWord2LRd+1], clk_i)

  // ---------------------------------------------------------------------------------------------
  // TFc .. TWords: carrier word, code aiding, code word, the update
  // ---------------------------------------------------------------------------------------------
  logic signed [RateWidth-1:0] fc_q;
  word_t                       bcn_q;
  word_t                       cw_q;
  csum_t                       kb_q;
  mul_res_t                    kah_q;
  loop_words_t                 alt_q;
  ctx_base_t                   keep_q;
  csum_t                       ka_q;
  word_t                       bkn_q;
  csum_t                       hka_q;
  csum_t                       cs_q;
  loop_upd_t                   upd_d;
  loop_upd_t                   upd_q;
  logic                        upd_flag_q;
  logic                        lane_q;

  always_comb begin : carrier_word
    mul_res_t fc_full;
    fc_full = mb_res;
    if (sc.init) begin
      fc_d = '0;
    end else if (fc_full > mul_res_t'(32'h7FFF_FFFF)) begin
      fc_d = 32'sh7FFF_FFFF;
    end else if (fc_full < -mul_res_t'(33'h0_8000_0000)) begin
      fc_d = -32'sh8000_0000;
    end else begin
      fc_d = fc_full[RateWidth-1:0];
    end
  end

  `ACG_FFLNR(fc_q, fc_d, at_i[TFc], clk_i)
  `ACG_FFLNR(psum_q, {w3l_q.aid.carr[RateWidth-1], w3l_q.aid.carr} + {fc_q[RateWidth-1], fc_q},
             at_i[TBase], clk_i)
  `ACG_FFLNR(
    bcn_q, sd.init ? (ld_q.carr_rate - w3l_q.aid.carr + (sd.corr ? ld_q.carr_corr : '0)) : w2l_q.bc,
    at_i[TBase], clk_i)
  `ACG_FFLNR(cw_q, bcn_q + w3l_q.aid.carr + fc_q, at_i[TCarr], clk_i)
  `ACG_FFLNR(kb_q, csum_t'({1'b0, w2l_q.bk}) + csum_t'($signed(w3l_q.aid.code)) + csum_t'($signed
             (fk_q[bank(win_lsb, TCarr)])), at_i[TCarr], clk_i)
  `ACG_FFLNR(kah_q, mb_res, at_i[TKaHi], clk_i)
  always_comb begin : alternative_words
    alt_d.code = sd.host_override ? w3l_q.ovr.code : w2l_q.uk;
    alt_d.carr = sd.host_override ? w3l_q.ovr.carr : w2l_q.uc;
  end

  `ACG_FFLNR(alt_q, alt_d, at_i[TAlt], clk_i)
  `ACG_FFLNR(keep_q, w2l_q, at_i[TAlt], clk_i)
  `ACG_FFLNR(ka_q, csum_t'(((kah_q <<< 16) + mb_res) >>> RatioFracBits), at_i[TKa], clk_i)

  always_comb begin : code_base
    csum_t bk_full;
    bk_full = csum_t'({1'b0, ld_q.code_rate}) - csum_t'($signed(w3l_q.aid.code)) - ka_q;
    bkn_d   = w2l_q.bk;
    if (sd.init) begin
      if (bk_full < 0) begin
        bkn_d = '0;
      end else if (bk_full > csum_t'({1'b0, 32'hFFFF_FFFF})) begin
        bkn_d = '1;
      end else begin
        bkn_d = bk_full[RateWidth-1:0];
      end
    end
  end

  `ACG_FFLNR(bkn_q, bkn_d, at_i[TCodeBase], clk_i)
  `ACG_FFLNR(hka_q, csum_t'($signed(w3l_q.aid.code)) + ka_q, at_i[TCodeBase], clk_i)
  `ACG_FFLNR(cs_q, kb_q + ka_q, at_i[TCodeBase], clk_i)

  always_comb begin : update_words
    csum_t code_sum;
    word_t code_new;
    code_sum = sd.init ? (csum_t'({1'b0, bkn_q}) + hka_q) : cs_q;
    if (code_sum < 0) begin
      code_new = '0;
    end else if (code_sum > csum_t'({1'b0, acg_pkg::CodeRateMax})) begin
      code_new = acg_pkg::CodeRateMax;
    end else begin
      code_new = code_sum[RateWidth-1:0];
    end
    upd_d              = '0;
    upd_d.chan         = ld_q.chan;
    upd_d.gen          = ld_q.gen;
    upd_d.target_epoch = ld_q.epoch_idx + 32'd2;
    if (sd.host_override || (sd.long_int && !sd.meas)) begin
      upd_d.code_rate = alt_q.code;
      upd_d.carr_rate = alt_q.carr;
    end else begin
      upd_d.code_rate = code_new;
      upd_d.carr_rate = cw_q;
    end
  end

  `ACG_FFLNR(upd_q, upd_d, at_i[TWords], clk_i)
  `ACG_FFLNR(upd_flag_q, sd.upd, at_i[TWords], clk_i)
  `ACG_FFLNR(lane_q, sd.lane, at_i[TWords], clk_i)

  assign upd_push_o    = at_i[TPush] && upd_flag_q;
  assign upd_release_o = at_i[TPush] && !upd_flag_q;
  assign upd_lane_o    = lane_q;
  assign upd_o         = upd_q;

  // ---------------------------------------------------------------------------------------------
  // Context writes: word 1 at TWord1Wr, word 2 at TPush
  // ---------------------------------------------------------------------------------------------
  always_comb begin : context_writes
    ctx_pred_t w1;
    ctx_base_t w2;
    w1.p   = pn_q;
    w1.w   = wn_q;
    w1.a   = an_q;
    w1.yp  = ycap_q[bank(win_lsb, TWord1Wr)];
    w1.s   = s_q[bank(win_lsb, TWord1Wr)];
    w1.q   = q_new_q;
    w1.thr = ref_q[bank(win_lsb, TWord1Wr)].thr;
    w1.rv  = ref_q[bank(win_lsb, TWord1Wr)].rv;
    w1.c   = cn_q;
    w2     = keep_q;
    w2.bc  = bcn_q;
    w2.bk  = bkn_q;
    w2.up  = upd_flag_q;
    if (upd_flag_q) begin
      w2.uc = upd_q.carr_rate;
      w2.uk = upd_q.code_rate;
    end
    ctx_wr_req_o  = at_i[TWord1Wr] || at_i[TPush];
    ctx_wr_word_o = at_i[TPush] ? CtxBase : CtxPred;
    ctx_wr_data_o = at_i[TPush] ? CtxWidth'(w2) : CtxWidth'(w1);
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_sets, acg_pkg::acg_is_pow2(NumSets) && (NumSets <= MaxSets))
  // Each multiplier issues at most once per offset modulo 8.
  localparam logic [7:0] MulAMask = (8'd1 << (TYIssue % 8)) | (8'd1 << (TT6Issue % 8))
      | (8'd1 << (TT7Issue % 8)) | (8'd1 << (TQIssue % 8)) | (8'd1 << (TF2Issue % 8))
      | (8'd1 << (TF3Issue % 8)) | (8'd1 << (TK2Issue % 8)) | (8'd1 << (TK3Issue % 8));
  localparam logic [7:0] MulBMask = (8'd1 << (TK1Issue % 8)) | (8'd1 << (TV1Issue % 8))
      | (8'd1 << (TGIssue % 8)) | (8'd1 << (TWIssue % 8)) | (8'd1 << (TKaHiIssue % 8))
      | (8'd1 << (TKaLoIssue % 8));
  `ACG_ASSERT_INIT(check_mul_a_phases, $countones(MulAMask) == 8)
  `ACG_ASSERT_INIT(check_mul_b_phases, $countones(MulBMask) == 6)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(at_known, !$isunknown(at_i), clk_i, rst_ni)
  `ACG_ASSERT(mul_a_onehot, $onehot0(
                              {at_i[TYIssue], at_i[TT6Issue], at_i[TT7Issue], at_i[TQIssue],
                               at_i[TF2Issue], at_i[TF3Issue], at_i[TK2Issue], at_i[TK3Issue]}),
              clk_i, rst_ni)
  `ACG_ASSERT(mul_b_onehot, $onehot0({at_i[TK1Issue], at_i[TV1Issue], at_i[TGIssue], at_i[TWIssue],
                                      at_i[TKaHiIssue], at_i[TKaLoIssue]}), clk_i, rst_ni)
  `ACG_ASSERT(push_exclusive, !(upd_push_o && upd_release_o), clk_i, rst_ni)
  `ACG_ASSERT(upd_known, upd_push_o |-> !$isunknown(upd_o), clk_i, rst_ni)
  // A channel's own update goes to the lane that serves it.
  `ACG_ASSERT(upd_lane, upd_push_o && (Cfg.num_lanes > 1) |-> upd_lane_o == upd_o.chan[0], clk_i,
              rst_ni)
`endif

endmodule
