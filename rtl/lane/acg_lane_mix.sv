// Carrier mixing (M) and saturating accumulation (A) of a lane: a bank of NM = NF / W complex
// mixers shared by the fingers at the decimated rate (W = preint_samples / lane_samples).
//
// A closed window (its sums u_f and COS, SIN of its centre phase, held on the inputs until the
// next window closes, at least W cycles later) is mixed in W steps: in step j (the j-th cycle
// after win_valid_i) the mixers take fingers j*NM .. j*NM + NM - 1:
// m_I = u_I c + u_Q s, m_Q = u_Q c - u_I s (two small products and their sum form one carry-save
// tree and one carry-propagate add). One cycle later stage A adds them:
// acc = sat(base + m) to +-(2^31 - 1), exact before the saturation; base is the finger's
// accumulator, or for the slot's first window the stored accumulators (zero when the slot
// opens an epoch), whose RAM word arrives in step 0 and is registered. A saturation sets the
// sticky overflow flag of the epoch.
// Latency: the last step's accumulators and the write-back tag a_tok_o (valid, last = the
// slot's end) are registered W + 1 cycles after win_valid_i. Handshakes: none, no stall.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lane_mix #(
  parameter  acg_pkg::acg_cfg_t Cfg          = acg_pkg::AcgCfgDefault,
  localparam int unsigned       NF           = Cfg.num_fingers,
  localparam int unsigned       W            = Cfg.preint_samples / Cfg.lane_samples,
  localparam int unsigned       PreWidth     = Cfg.sbuf_comp_bits + 3 + $clog2(Cfg.preint_samples),
  localparam int unsigned       AmpWidth     = acg_pkg::CarrAmpWidth,
  localparam int unsigned       AccWordWidth = acg_lane_pkg::acc_word_width(Cfg.num_fingers),
  localparam int unsigned       AW           = acg_pkg::AccWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // async reset
  // Closed window (from stage P)
  input logic win_valid_i,  // a window closed: step 0 now
  input acg_lane_pkg::lane_tok_t win_tok_i,  // its frame-end tag
  input logic signed [NF-1:0][PreWidth-1:0] win_sum_i_i,  // u_f, I
  input logic signed [NF-1:0][PreWidth-1:0] win_sum_q_i,  // u_f, Q
  input logic signed [AmpWidth-1:0] win_cos_i,  // COS of the centre phase
  input logic signed [AmpWidth-1:0] win_sin_i,  // SIN of the centre phase
  // Channel state RAM: accumulators of a continued epoch (in step 0 of the slot's first window)
  input logic [AccWordWidth-1:0] acc_rd_data_i,  // stored word
  // Results
  output acg_lane_pkg::lane_tok_t a_tok_o,  // write-back tag after the last step
  output logic signed [NF-1:0][AW-1:0] acc_i_o,  // accumulators I
  output logic signed [NF-1:0][AW-1:0] acc_q_o,  // accumulators Q
  output logic acc_ovf_o,  // overflow flag
  output logic busy_o  // a mixer step in M or A
);

  localparam int unsigned NM = NF / W;
  localparam int unsigned StepWidth = (W > 1) ? $clog2(W) : 1;
  localparam logic [StepWidth-1:0] StepLast = StepWidth'(W - 1);
  localparam int unsigned MixWidth = PreWidth + AmpWidth;  // |u c + u' s| < 2^(Pre+Amp-1)
  localparam int unsigned SumWidth = AW + 1;  // accumulator plus one mixed window, exact
  localparam logic signed [SumWidth-1:0] AccMax = SumWidth'((64'd1 << (AW - 1)) - 1);
  localparam logic signed [SumWidth-1:0] AccMin = -AccMax;

  typedef logic signed [PreWidth-1:0] pre_t;
  typedef logic signed [MixWidth-1:0] mix_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [AW-1:0] acc_t;

  // Step sequencer.
  logic                                       step_valid;
  logic                    [   StepWidth-1:0] step;
  logic                    [   StepWidth-1:0] step_d;
  logic                    [   StepWidth-1:0] step_q;
  logic                                       stepping_d;
  logic                                       stepping_q;

  // Stage M registers.
  mix_t                    [          NM-1:0] mix_i;
  mix_t                    [          NM-1:0] mix_q;
  mix_t                    [          NM-1:0] m_mix_i_q;
  mix_t                    [          NM-1:0] m_mix_q_q;
  logic                                       m_valid_q;
  logic                    [   StepWidth-1:0] m_step_q;
  acg_lane_pkg::lane_tok_t                    m_tok_q;
  logic                                       stored_load;
  logic                    [AccWordWidth-1:0] m_acc_q;

  // Stage A.
  acc_t                    [          NF-1:0] acc_i_d;
  acc_t                    [          NF-1:0] acc_q_d;
  logic                    [          NF-1:0] acc_load;
  logic                                       ovf_d;
  acg_lane_pkg::lane_tok_t                    a_tok_d;

  // ---------------------------------------------------------------------------------------------
  // Step sequencer: W steps per window; the next window closes W cycles later at the earliest
  // ---------------------------------------------------------------------------------------------
  always_comb begin : sequencer
    step_valid = win_valid_i || stepping_q;
    step       = win_valid_i ? '0 : step_q;
    step_d     = step_q;
    stepping_d = stepping_q;
    if (step_valid) begin
      step_d     = (step == StepLast) ? '0 : step + 1'b1;
      stepping_d = (step != StepLast);
    end
  end

  `ACG_FF(step_q, step_d, '0, clk_i, rst_ni)
  `ACG_FF(stepping_q, stepping_d, 1'b0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Stage M: the NM mixers on the fingers of the step, multiplication by exp(-j theta_c)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : mixing
    pre_t u_i;
    pre_t u_q;
    for (int unsigned i = 0; i < NM; i++) begin
      u_i = win_sum_i_i[i];
      u_q = win_sum_q_i[i];
      for (int unsigned j = 1; j < W; j++) begin
        if (32'(step) == j) begin
          u_i = win_sum_i_i[j*NM+i];
          u_q = win_sum_q_i[j*NM+i];
        end
      end
      mix_i[i] = mix_t'(u_i) * mix_t'(win_cos_i) + mix_t'(u_q) * mix_t'(win_sin_i);
      mix_q[i] = mix_t'(u_q) * mix_t'(win_cos_i) - mix_t'(u_i) * mix_t'(win_sin_i);
    end
    stored_load = win_valid_i && win_tok_i.first && !win_tok_i.fresh;
  end

  `ACG_FF(m_valid_q, step_valid, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(m_step_q, step, step_valid, clk_i)
  `ACG_FFLNR(m_tok_q, win_tok_i, win_valid_i, clk_i)
  `ACG_FFLNR(m_mix_i_q, mix_i, step_valid, clk_i)
  `ACG_FFLNR(m_mix_q_q, mix_q, step_valid, clk_i)
  `ACG_FFLNR(m_acc_q, acc_rd_data_i, stored_load, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Stage A: saturating accumulation of the step's fingers. Stored word:
  // {overflow, Q[NF-1:0], I[NF-1:0]}.
  // ---------------------------------------------------------------------------------------------
  function automatic sum_t saturate(sum_t value);
    if (value > AccMax) begin
      return AccMax;
    end
    if (value < AccMin) begin
      return AccMin;
    end
    return value;
  endfunction

  always_comb begin : accumulate
    acc_t base_i;
    acc_t base_q;
    logic base_ovf;
    sum_t sum_i;
    sum_t sum_q;
    sum_i    = '0;
    sum_q    = '0;
    base_ovf = acc_ovf_o;
    if (m_tok_q.first && (m_step_q == '0)) begin
      base_ovf = m_tok_q.fresh ? 1'b0 : m_acc_q[AccWordWidth-1];
    end
    acc_i_d  = acc_i_o;
    acc_q_d  = acc_q_o;
    acc_load = '0;
    for (int unsigned f = 0; f < NF; f++) begin
      base_i = acc_i_o[f];
      base_q = acc_q_o[f];
      if (m_tok_q.first) begin
        base_i = m_tok_q.fresh ? acc_t'(0) : acc_t'(m_acc_q[f*AW+:AW]);
        base_q = m_tok_q.fresh ? acc_t'(0) : acc_t'(m_acc_q[(NF+f)*AW+:AW]);
      end
      if (32'(m_step_q) == f / NM) begin
        sum_i       = sum_t'(base_i) + sum_t'(m_mix_i_q[f%NM]);
        sum_q       = sum_t'(base_q) + sum_t'(m_mix_q_q[f%NM]);
        acc_i_d[f]  = acc_t'(saturate(sum_i));
        acc_q_d[f]  = acc_t'(saturate(sum_q));
        acc_load[f] = m_valid_q;
        base_ovf    = base_ovf || (saturate(sum_i) != sum_i) || (saturate(sum_q) != sum_q);
      end
    end
    ovf_d   = base_ovf;
    a_tok_d = '0;
    if (m_valid_q && (m_step_q == StepLast)) begin
      a_tok_d       = m_tok_q;
      a_tok_d.valid = 1'b1;
      a_tok_d.pad   = 1'b0;
      a_tok_d.last  = m_tok_q.slot_end;
    end
  end

  for (genvar f = 0; f < NF; f++) begin : gen_acc
    `ACG_FFLNR(acc_i_o[f], acc_i_d[f], acc_load[f], clk_i)
    `ACG_FFLNR(acc_q_o[f], acc_q_d[f], acc_load[f], clk_i)
  end
  `ACG_FFLNR(acc_ovf_o, ovf_d, m_valid_q, clk_i)
  `ACG_FF(a_tok_o, a_tok_d, '0, clk_i, rst_ni)

  assign busy_o = step_valid || m_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_mixers, (NM >= 1) && (NM * W == NF))
  `ACG_ASSERT_INIT(check_acc_word, AccWordWidth == 2 * NF * AW + 1)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // The mixer bank is free when a window closes: windows close at least W cycles apart.
  `ACG_ASSERT(mixer_free, win_valid_i |-> !stepping_q, clk_i, rst_ni)
  `ACG_ASSERT(acc_read_known,
              m_valid_q && m_tok_q.first && !m_tok_q.fresh |-> !$isunknown(m_acc_q), clk_i, rst_ni)
`endif

endmodule
