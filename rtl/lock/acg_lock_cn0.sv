// Lock unit, C/N0 estimator and code lock (doc/units/lock.rst, "C/N0 estimator"): block powers
// with multiplier B, smoothing, the logarithm (leading-one detector, shifter, tables) and the
// estimate, with the C/N0 RAM.
//
// Function: multiplier B forms SI^2 (t = 6), SQ^2 (t = 7) and M W as two partial products
// (t = 8, 9); NBP at t = 8, D at t = 9, M W at t = 10, E at t = 11; the C/N0 word is read at
// t = 10, smoothed at t = 11..13; the leading-one detector, shifter and tables serve Ds (t = 13,
// 14, 15) and Es (t = 14, 15, 16); the estimate is formed at t = 17..19, code lock at t = 20 and
// the word written at t = 20 (block ends and restarts only).
// Latency: fixed; cn0' and cn0_valid' at t = 20..23, code_lock' at t = 21..24.
// Handshakes: none. A register command reads the C/N0 word only while the pipeline is empty.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lock_cn0 #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned ChanWidth = $clog2(NC),
  localparam int unsigned NumOffsets = acg_lock_pkg::NumOffsets
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset
  // Schedule
  input logic [NumOffsets-1:0] vld_i,  // an epoch at offset t
  input logic [ChanWidth-1:0] chan_t10_i,  // channel, t = 9..12
  input logic [ChanWidth-1:0] chan_t20_i,  // channel, t = 17..20
  input acg_lock_pkg::lock_glob_t glob_i,  // global parameters
  input logic [acg_lock_pkg::LenWidth-1:0] win_i,  // M (t = 1..4)
  input logic [acg_pkg::Cn0Width-1:0] cn0_ofs_i,  // t = 16..19
  // From acg_lock_front
  input logic rst_i,  // t = 3..6
  input logic en_i,  // t = 3..6
  input logic blk_end_i,  // t = 3..6
  input logic signed [acg_lock_pkg::SumWidth-1:0] si_i,  // t = 6..9
  input logic signed [acg_lock_pkg::SumWidth-1:0] sq_i,  // t = 6..9
  input logic [acg_lock_pkg::WideWidth-1:0] w_i,  // t = 8..11
  // Results
  output logic [acg_lock_pkg::NbpWidth-1:0] nbp_o,  // t = 9..12
  output logic [acg_pkg::Cn0Width-1:0] cn0_o,  // t = 20..23
  output logic cn0_valid_o,  // t = 20..23
  output logic code_lock_o,  // t = 21..24
  // Register command read (pipeline empty)
  input logic cmd_rd_i,
  input logic [ChanWidth-1:0] cmd_chan_i,
  output acg_lock_pkg::lock_cs_t cmd_cs_o  // next cycle
);

  import acg_lock_pkg::*;
  import acg_lock_log_pkg::*;

  localparam int unsigned T4 = 4;
  localparam int unsigned T6 = 6;
  localparam int unsigned T7 = 7;
  localparam int unsigned T8 = 8;
  localparam int unsigned T9 = 9;
  localparam int unsigned T10 = 10;
  localparam int unsigned T11 = 11;
  localparam int unsigned T12 = 12;
  localparam int unsigned T13 = 13;
  localparam int unsigned T14 = 14;
  localparam int unsigned T15 = 15;
  localparam int unsigned T16 = 16;
  localparam int unsigned T17 = 17;
  localparam int unsigned T18 = 18;
  localparam int unsigned T19 = 19;
  localparam int unsigned T20 = 20;
  localparam int unsigned ProdBWidth = 2 * MulBWidth;
  localparam logic [StabWidth-1:0] NbMax = '1;
  localparam logic [Cn0Width-1:0] Cn0Max = '1;

  typedef logic signed [ProdBWidth-1:0] prodb_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [NbpWidth-1:0] nbp_t;
  typedef logic [LogBitsWidth-1:0] lbits_t;
  typedef logic [LogMantBits-1:0] lmant_t;
  typedef logic signed [DbWidth-1:0] db_t;

  // bitlen of a non-negative operand below 2^41.
  function automatic lbits_t bit_length(logic [LogInWidth-1:0] value);
    lbits_t result;
    result = '0;
    for (int unsigned b = 0; b < LogInWidth; b++) begin
      if (value[b]) begin
        result = lbits_t'(b + 1);
      end
    end
    return result;
  endfunction

  // The six bits after the leading one of a value of bitlen b (b >= 1): the value times
  // 2^(7 - b), modulo 64.
  function automatic lmant_t mantissa(logic [LogInWidth-1:0] value, lbits_t b);
    return lmant_t'({value, {LogMantBits{1'b0}}} >> (b - lbits_t'(1)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control flags of the epoch (t = 6: valid 7..10; 10: 11..14; 14: 15..18; 18: 19..22)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic rst;
    logic en;
    logic blk;
  } flags_t;

  flags_t                flags_in;
  flags_t                flags6_q;
  flags_t                flags10_q;
  flags_t                flags14_q;
  flags_t                flags18_q;
  logic   [LenWidth-1:0] win4_q;
  logic   [LenWidth-1:0] win7_q;

  assign flags_in = '{rst: rst_i, en: en_i, blk: blk_end_i};

  `ACG_FFLNR(flags6_q, flags_in, vld_i[T6], clk_i)
  `ACG_FFLNR(flags10_q, flags6_q, vld_i[T10], clk_i)
  `ACG_FFLNR(flags14_q, flags10_q, vld_i[T14], clk_i)
  `ACG_FFLNR(flags18_q, flags14_q, vld_i[T18], clk_i)
  `ACG_FFLNR(win4_q, win_i, vld_i[T4], clk_i)
  `ACG_FFLNR(win7_q, win4_q, vld_i[T7], clk_i)

  // ---------------------------------------------------------------------------------------------
  // Multiplier B and the block powers (t = 6..11)
  // ---------------------------------------------------------------------------------------------
  logic signed [MulBWidth-1:0] mulb_a;
  logic signed [MulBWidth-1:0] mulb_b;
  prodb_t                      mulb_p;
  prodb_t                      mb6_q;
  prodb_t                      mb7_q;
  prodb_t                      mb8_q;
  prodb_t                      mb9_q;
  nbp_t                        nbp8_q;
  diff_t                       d9_q;
  nbp_t                        mw10_q;
  nbp_t                        e11_q;

  always_comb begin : mul_b_operands
    mulb_a = '0;
    mulb_b = '0;
    if (vld_i[T6]) begin
      mulb_a = MulBWidth'(si_i);
      mulb_b = MulBWidth'(si_i);
    end else if (vld_i[T7]) begin
      mulb_a = MulBWidth'(sq_i);
      mulb_b = MulBWidth'(sq_i);
    end else if (vld_i[T8]) begin
      mulb_a = MulBWidth'($signed({1'b0, win7_q}));
      mulb_b = $signed({1'b0, w_i[WLowBits-1:0]});
    end else if (vld_i[T9]) begin
      mulb_a = MulBWidth'($signed({1'b0, win7_q}));
      mulb_b = MulBWidth'($signed({1'b0, w_i[WideWidth-1:WLowBits]}));
    end
    mulb_p = prodb_t'(mulb_a) * prodb_t'(mulb_b);
  end

  `ACG_FFLNR(mb6_q, mulb_p, vld_i[T6], clk_i)
  `ACG_FFLNR(mb7_q, mulb_p, vld_i[T7], clk_i)
  `ACG_FFLNR(mb8_q, mulb_p, vld_i[T8], clk_i)
  `ACG_FFLNR(mb9_q, mulb_p, vld_i[T9], clk_i)
  `ACG_FFLNR(nbp8_q, nbp_t'(mb6_q) + nbp_t'(mb7_q), vld_i[T8], clk_i)
  `ACG_FFLNR(d9_q, diff_t'({1'b0, nbp8_q}) - diff_t'({1'b0, w_i}), vld_i[T9], clk_i)
  `ACG_FFLNR(mw10_q, (nbp_t'(mb9_q) << WLowBits) + nbp_t'(mb8_q), vld_i[T10], clk_i)
  `ACG_FFLNR(e11_q, mw10_q - nbp8_q, vld_i[T11], clk_i)

  assign nbp_o = nbp8_q;

  // ---------------------------------------------------------------------------------------------
  // C/N0 RAM: read at t = 10, written at t = 20
  // ---------------------------------------------------------------------------------------------
  logic                     cs_rd;
  logic     [ChanWidth-1:0] cs_rd_addr;
  lock_cs_t                 cs_rd_data;
  lock_cs_t                 cs_b;
  logic                     cs_wr;
  lock_cs_t                 cs_wr_data;

  always_comb begin : cs_read_port
    cs_rd      = vld_i[T10] || cmd_rd_i;
    cs_rd_addr = cmd_rd_i ? cmd_chan_i : chan_t10_i;
  end

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_cs_t))
  ) u_cs_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (cs_rd),
    .rd_addr_i(cs_rd_addr),
    .rd_data_o(cs_rd_data),
    .wr_req_i (cs_wr),
    .wr_addr_i(chan_t20_i),
    .wr_data_i(cs_wr_data),
    .wr_mask_i(1'b1)
  );

  assign cmd_cs_o = cs_rd_data;

  // Stored word or restart values (valid t = 11..14).
  always_comb begin : cn0_before
    cs_b = flags10_q.rst ? '0 : cs_rd_data;
  end

  // ---------------------------------------------------------------------------------------------
  // t = 11..13: smoothing
  // ---------------------------------------------------------------------------------------------
  logic signed [  DiffWidth:0] dd11_q;
  logic signed [  DiffWidth:0] de12_q;
  diff_t                       ds12_d;
  diff_t                       ds12_q;
  nbp_t                        es13_d;
  nbp_t                        es13_q;
  logic        [StabWidth-1:0] nb12_q;
  logic                        first11_q;
  logic                        cnv13_q;
  logic        [StabWidth-1:0] cn0_min;
  logic        [ Cn0Width-1:0] cn0b14_q;

  `ACG_FFLNR(dd11_q, (DiffWidth + 1)'(d9_q) - (DiffWidth + 1)'(cs_b.ds), vld_i[T11], clk_i)
  `ACG_FFLNR(first11_q, cs_b.nb == '0, vld_i[T11], clk_i)

  always_comb begin : smooth
    ds12_d = cs_b.ds;
    es13_d = cs_b.es;
    if (flags10_q.blk) begin
      ds12_d = first11_q ? d9_q : cs_b.ds + diff_t'(dd11_q >>> glob_i.cn0_shift);
      es13_d = first11_q ? e11_q : nbp_t'($signed({1'b0, cs_b.es}) + (de12_q >>> glob_i.cn0_shift));
    end
  end

  `ACG_FFLNR(ds12_q, ds12_d, vld_i[T12], clk_i)
  `ACG_FFLNR(de12_q, $signed({2'b0, e11_q}) - $signed({2'b0, cs_b.es}), vld_i[T12], clk_i)
  `ACG_FFLNR(nb12_q, (flags10_q.blk && (cs_b.nb != NbMax)) ? cs_b.nb + 8'd1 : cs_b.nb, vld_i[T12],
             clk_i)
  `ACG_FFLNR(es13_q, es13_d, vld_i[T13], clk_i)

  assign cn0_min = (glob_i.cn0_min == '0) ? 8'd1 : glob_i.cn0_min;

  `ACG_FFLNR(cnv13_q, nb12_q >= cn0_min, vld_i[T13], clk_i)
  `ACG_FFLNR(cn0b14_q, cs_b.cn0, vld_i[T14], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 13..16: logarithms of Ds' and Es' (one detector, shifter and table pair, two uses)
  // ---------------------------------------------------------------------------------------------
  logic       [LogInWidth-1:0] lod_in;
  lbits_t                      lod_bits;
  logic       [LogInWidth-1:0] sh_in;
  lbits_t                      sh_bits;
  lmant_t                      sh_mant;
  lbits_t                      rom_bits;
  lmant_t                      rom_mant;
  log_value_t                  rom_exp;
  log_value_t                  rom_man;
  lbits_t                      bd13_q;
  lbits_t                      be14_q;
  lmant_t                      jd14_q;
  lmant_t                      je15_q;
  log_value_t                  expd15_q;
  log_value_t                  mand15_q;
  log_value_t                  expe16_q;
  log_value_t                  mane16_q;
  logic                        dpos13_q;
  logic                        ez14_q;
  diff_t                       ds16_q;
  nbp_t                        es17_q;
  logic       [ StabWidth-1:0] nb16_q;

  always_comb begin : log_units
    lod_in   = vld_i[T14] ? LogInWidth'(es13_q) : LogInWidth'(ds12_q);
    lod_bits = bit_length(lod_in);
    sh_in    = vld_i[T15] ? LogInWidth'(es13_q) : LogInWidth'(ds12_q);
    sh_bits  = vld_i[T15] ? be14_q : bd13_q;
    sh_mant  = mantissa(sh_in, sh_bits);
    rom_bits = vld_i[T16] ? be14_q : bd13_q;
    rom_mant = vld_i[T16] ? je15_q : jd14_q;
    rom_exp  = log_exp(rom_bits - lbits_t'(1));
    rom_man  = log_mant(rom_mant);
  end

  `ACG_FFLNR(bd13_q, lod_bits, vld_i[T13], clk_i)
  `ACG_FFLNR(dpos13_q, ds12_q > 0, vld_i[T13], clk_i)
  `ACG_FFLNR(be14_q, lod_bits, vld_i[T14], clk_i)
  `ACG_FFLNR(jd14_q, sh_mant, vld_i[T14], clk_i)
  `ACG_FFLNR(ez14_q, es13_q == '0, vld_i[T14], clk_i)
  `ACG_FFLNR(je15_q, sh_mant, vld_i[T15], clk_i)
  `ACG_FFLNR(expd15_q, rom_exp, vld_i[T15], clk_i)
  `ACG_FFLNR(mand15_q, rom_man, vld_i[T15], clk_i)
  `ACG_FFLNR(expe16_q, rom_exp, vld_i[T16], clk_i)
  `ACG_FFLNR(mane16_q, rom_man, vld_i[T16], clk_i)
  `ACG_FFLNR(ds16_q, ds12_q, vld_i[T16], clk_i)
  `ACG_FFLNR(nb16_q, nb12_q, vld_i[T16], clk_i)
  `ACG_FFLNR(es17_q, es13_q, vld_i[T17], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 16..20: estimate, code lock, C/N0 word write
  // ---------------------------------------------------------------------------------------------
  log_value_t                dbd16_q;
  log_value_t                dbe17_q;
  db_t                       a17_q;
  db_t                       s18_q;
  logic       [Cn0Width-1:0] cn0_19_d;
  logic       [Cn0Width-1:0] cn0_19_q;
  logic                      cnv19_q;
  logic                      cl20_q;
  logic                      dpos17_q;
  logic                      ez17_q;
  logic                      cnv17_q;
  logic       [Cn0Width-1:0] cn0b18_q;

  `ACG_FFLNR(dbd16_q, expd15_q + mand15_q, vld_i[T16], clk_i)
  `ACG_FFLNR(dbe17_q, expe16_q + mane16_q, vld_i[T17], clk_i)
  `ACG_FFLNR(a17_q, db_t'({2'b0, cn0_ofs_i}) + db_t'({2'b0, dbd16_q}), vld_i[T17], clk_i)
  `ACG_FFLNR(s18_q, a17_q - db_t'({2'b0, dbe17_q}), vld_i[T18], clk_i)
  `ACG_FFLNR(dpos17_q, dpos13_q, vld_i[T17], clk_i)
  `ACG_FFLNR(ez17_q, ez14_q, vld_i[T17], clk_i)
  `ACG_FFLNR(cnv17_q, cnv13_q, vld_i[T17], clk_i)
  `ACG_FFLNR(cn0b18_q, cn0b14_q, vld_i[T18], clk_i)

  always_comb begin : estimate
    cn0_19_d = cn0b18_q;
    if (flags18_q.blk) begin
      if (!dpos17_q) begin
        cn0_19_d = '0;
      end else if (ez17_q) begin
        cn0_19_d = Cn0Max;
      end else if (s18_q < 0) begin
        cn0_19_d = '0;
      end else if (s18_q > db_t'({2'b0, Cn0Max})) begin
        cn0_19_d = Cn0Max;
      end else begin
        cn0_19_d = Cn0Width'(s18_q);
      end
    end
  end

  `ACG_FFLNR(cn0_19_q, cn0_19_d, vld_i[T19], clk_i)
  `ACG_FFLNR(cnv19_q, cnv17_q, vld_i[T19], clk_i)
  `ACG_FFLNR(cl20_q, cnv19_q && (cn0_19_q >= glob_i.cl_thr), vld_i[T20], clk_i)

  always_comb begin : cs_write_port
    cs_wr          = vld_i[T20] && flags18_q.en && (flags18_q.blk || flags18_q.rst);
    cs_wr_data.nb  = nb16_q;
    cs_wr_data.ds  = ds16_q;
    cs_wr_data.es  = es17_q;
    cs_wr_data.cn0 = cn0_19_q;
  end

  assign cn0_o       = cn0_19_q;
  assign cn0_valid_o = cnv19_q;
  assign code_lock_o = cl20_q;

  // Bits this module does not read: other modules' global parameters and the sign bits of the
  // non-negative products.
  logic unused_bits;

  assign unused_bits = ^{glob_i, mb6_q[43:40], mb7_q[43:40], mb8_q[43:40], mb9_q[43:40]};

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_offsets, NumOffsets > T20)
  `ACG_ASSERT_INIT(check_w_split, WideWidth - WLowBits < MulBWidth)

`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(mul_b_one_user, $onehot0(vld_i[T9:T6]), clk_i, rst_ni)
  `ACG_ASSERT(e_not_negative, (vld_i[T11] && flags10_q.blk) |-> (mw10_q >= nbp8_q), clk_i, rst_ni)
  `ACG_ASSERT(es_not_negative, vld_i[T13] |-> !$isunknown(es13_q), clk_i, rst_ni)
  `ACG_ASSERT(write_known, cs_wr |-> !$isunknown({chan_t20_i, cs_wr_data}), clk_i, rst_ni)
`endif

endmodule
