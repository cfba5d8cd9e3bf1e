// Code wipe-off (W) and pre-integration (P) of a lane, the window centre phase, and the delay of
// the F-stage samples and tags past the code generator's C1 and C2.
//
// C1: the carrier table index of the window whose last group (or pad cycle) is in C1:
//     theta_c = theta(n0) + q*rate + r*floor(rate/2) mod 2^32, q = (M-1) >> 1, r = (M-1) & 1,
//     index theta_c[31:26] (a sum of the phase and shifted copies of the rate).
// W:  p = F_f(n) * s(n) for I and Q, every finger and sample (masked samples have F = 0).
// P:  u_f = (first group of the window ? 0 : u_f) + the sum of the group's L products; at the
//     frame end the window's sums and COS, SIN of its index are registered on win_*_o, where
//     they stay until the next window closes (at least W cycles later) for the mixer bank; the
//     first window of a slot that continues an epoch requests its accumulators here.
// Latency: F registers to W inputs 2 cycles, W to win_*_o 2 cycles. Handshakes: none, no stall.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lane_mac #(
  parameter  acg_pkg::acg_cfg_t Cfg         = acg_pkg::AcgCfgDefault,
  localparam int unsigned       L           = Cfg.lane_samples,
  localparam int unsigned       NF          = Cfg.num_fingers,
  localparam int unsigned       FW          = acg_codegen_pkg::FingerWidth,
  localparam int unsigned       SampleWidth = 2 * Cfg.sbuf_comp_bits,
  localparam int unsigned       LocalWidth  = $clog2(Cfg.num_channels / Cfg.num_lanes),
  localparam int unsigned       PreWidth    = Cfg.sbuf_comp_bits + 3 + $clog2(Cfg.preint_samples),
  localparam int unsigned       AmpWidth    = acg_pkg::CarrAmpWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // async reset
  // Stage F outputs
  input acg_lane_pkg::lane_tok_t f_tok_i,  // group tag
  input logic [L-1:0][SampleWidth-1:0] f_samples_i,  // samples {I, Q}
  input acg_lane_pkg::win_phase_t f_win_i,  // centre-phase inputs of the last window
  // Code generator outputs (aligned with stage W)
  input logic cg_valid_i,  // finger values valid
  input logic signed [NF-1:0][L-1:0][FW-1:0] cg_finger_i,  // F_f(n)
  // Channel state RAM: accumulators of a continued epoch
  output logic acc_rd_req_o,  // read (stage P)
  output logic [LocalWidth-1:0] acc_rd_chan_o,  // local channel
  // Tags and the closed window
  output acg_lane_pkg::lane_tok_t w_tok_o,  // tag in stage W
  output logic win_valid_o,  // a window closed in the previous cycle
  output acg_lane_pkg::lane_tok_t win_tok_o,  // its frame-end tag
  output logic signed [NF-1:0][PreWidth-1:0] win_sum_i_o,  // u_f, I
  output logic signed [NF-1:0][PreWidth-1:0] win_sum_q_o,  // u_f, Q
  output logic signed [AmpWidth-1:0] win_cos_o,  // COS of its centre phase
  output logic signed [AmpWidth-1:0] win_sin_o,  // SIN of its centre phase
  output logic busy_o  // a group or pad cycle in C1..P
);

  localparam int unsigned CB = Cfg.sbuf_comp_bits;
  localparam int unsigned ProdWidth = CB + 3;  // |F s| <= 8 (2^(CB-1) - 1)
  localparam int unsigned TableIdxWidth = acg_pkg::CarrTableIdxWidth;
  localparam int unsigned PhaseWidth = acg_pkg::CarrPhaseWidth;
  localparam int unsigned CountWidth = acg_lane_pkg::WinCountWidth;

  typedef logic signed [CB-1:0] comp_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [PreWidth-1:0] pre_t;
  typedef logic [TableIdxWidth-1:0] idx_t;

  // Delay of stage F past C1 and C2.
  acg_lane_pkg::lane_tok_t                           d1_tok_q;
  acg_lane_pkg::lane_tok_t                           d2_tok_q;
  logic                    [ L-1:0][SampleWidth-1:0] d1_samples_q;
  logic                    [ L-1:0][SampleWidth-1:0] d2_samples_q;
  idx_t                                              centre_idx;
  idx_t                                              d1_idx_q;
  idx_t                                              d2_idx_q;
  idx_t                                              w_idx_q;

  // Stage registers.
  prod_t                   [NF-1:0][          L-1:0] prod_i;
  prod_t                   [NF-1:0][          L-1:0] prod_q;
  prod_t                   [NF-1:0][          L-1:0] w_prod_i_q;
  prod_t                   [NF-1:0][          L-1:0] w_prod_q_q;
  acg_lane_pkg::lane_tok_t                           w_tok_q;
  pre_t                    [NF-1:0]                  sum_i_d;
  pre_t                    [NF-1:0]                  sum_q_d;
  pre_t                    [NF-1:0]                  sum_i_q;
  pre_t                    [NF-1:0]                  sum_q_q;
  logic                                              win_close;

  // ---------------------------------------------------------------------------------------------
  // C1: table index of the window centre. (M - 1) * rate / 2 = q*rate + r*floor(rate/2), all
  // modulo 2^32; a window of no sample contributes zero sums, its index does not matter.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : centre_phase
    logic [CountWidth-1:0] count_m1;
    logic [PhaseWidth-1:0] phase;
    logic [PhaseWidth-1:0] rate;
    count_m1 = f_win_i.count - 1'b1;
    rate     = f_win_i.rate;
    phase    = f_win_i.theta;
    for (int unsigned b = 1; b < $clog2(Cfg.preint_samples); b++) begin
      if (count_m1[b]) begin
        phase = phase + (rate << (b - 1));
      end
    end
    if (count_m1[0]) begin
      phase = phase + {rate[PhaseWidth-1], rate[PhaseWidth-1:1]};
    end
    centre_idx = phase[PhaseWidth-1-:TableIdxWidth];
  end

  // ---------------------------------------------------------------------------------------------
  // Delay of the F-stage samples, tags and the window index to stages W and P
  // ---------------------------------------------------------------------------------------------
  `ACG_FF(d1_tok_q, f_tok_i, '0, clk_i, rst_ni)
  `ACG_FF(d2_tok_q, d1_tok_q, '0, clk_i, rst_ni)
  `ACG_FFLNR(d1_samples_q, f_samples_i, f_tok_i.valid, clk_i)
  `ACG_FFLNR(d2_samples_q, d1_samples_q, d1_tok_q.valid, clk_i)
  `ACG_FFLNR(d1_idx_q, centre_idx, f_tok_i.frame_last, clk_i)
  `ACG_FFLNR(d2_idx_q, d1_idx_q, d1_tok_q.frame_last, clk_i)

  assign w_tok_o = d2_tok_q;

  // ---------------------------------------------------------------------------------------------
  // Stage W: code wipe-off. A group the code generator did not step (refused configuration)
  // contributes nothing.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : wipe_off
    comp_t s_i;
    comp_t s_q;
    prod_t fv;
    for (int unsigned k = 0; k < L; k++) begin
      s_i = comp_t'(d2_samples_q[k][SampleWidth-1:CB]);
      s_q = comp_t'(d2_samples_q[k][CB-1:0]);
      for (int unsigned f = 0; f < NF; f++) begin
        fv           = cg_valid_i ? prod_t'(signed'(cg_finger_i[f][k])) : prod_t'(0);
        prod_i[f][k] = fv * prod_t'(s_i);
        prod_q[f][k] = fv * prod_t'(s_q);
      end
    end
  end

  `ACG_FF(w_tok_q, d2_tok_q, '0, clk_i, rst_ni)
  `ACG_FFLNR(w_prod_i_q, prod_i, d2_tok_q.valid, clk_i)
  `ACG_FFLNR(w_prod_q_q, prod_q, d2_tok_q.valid, clk_i)
  `ACG_FFLNR(w_idx_q, d2_idx_q, d2_tok_q.frame_last, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Stage P: window sums; at the frame end the window goes to the mixer bank
  // ---------------------------------------------------------------------------------------------
  always_comb begin : pre_integration
    pre_t acc_i;
    pre_t acc_q;
    for (int unsigned f = 0; f < NF; f++) begin
      acc_i = w_tok_q.win_first ? pre_t'(0) : sum_i_q[f];
      acc_q = w_tok_q.win_first ? pre_t'(0) : sum_q_q[f];
      for (int unsigned k = 0; k < L; k++) begin
        acc_i = acc_i + pre_t'(w_prod_i_q[f][k]);
        acc_q = acc_q + pre_t'(w_prod_q_q[f][k]);
      end
      sum_i_d[f] = w_tok_q.valid ? acc_i : sum_i_q[f];
      sum_q_d[f] = w_tok_q.valid ? acc_q : sum_q_q[f];
    end
  end

  assign win_close = w_tok_q.frame_last;

  `ACG_FFLNR(sum_i_q, sum_i_d, w_tok_q.valid, clk_i)
  `ACG_FFLNR(sum_q_q, sum_q_d, w_tok_q.valid, clk_i)
  `ACG_FF(win_valid_o, win_close, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(win_tok_o, w_tok_q, win_close, clk_i)
  `ACG_FFLNR(win_sum_i_o, sum_i_d, win_close, clk_i)
  `ACG_FFLNR(win_sum_q_o, sum_q_d, win_close, clk_i)
  `ACG_FFLNR(win_cos_o, acg_lane_pkg::carr_cos(w_idx_q), win_close, clk_i)
  `ACG_FFLNR(win_sin_o, acg_lane_pkg::carr_sin(w_idx_q), win_close, clk_i)

  // Accumulator read of a slot's first window that continues an epoch; the data arrive with
  // the window's first mixer step.
  assign acc_rd_req_o = win_close && w_tok_q.first && !w_tok_q.fresh;
  assign acc_rd_chan_o = LocalWidth'(w_tok_q.lchan);

  assign busy_o = f_tok_i.valid || f_tok_i.pad || d1_tok_q.valid || d1_tok_q.pad
               || d2_tok_q.valid || d2_tok_q.pad || w_tok_q.valid || w_tok_q.pad;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_count, Cfg.preint_samples < (1 << CountWidth))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // The code generator's output belongs to the group in stage W.
  `ACG_ASSERT(codegen_aligned, cg_valid_i |-> d2_tok_q.valid, clk_i, rst_ni)
  // |F| <= 8: the finger-function weights of the specification (at most four nonzero, |w| <= 2).
  `ACG_ASSERT(finger_bound, cg_valid_i |-> finger_values_ok(cg_finger_i), clk_i, rst_ni)
  // A window frame ends on a group or on a pad cycle, never on an empty cycle.
  `ACG_ASSERT(frame_end_tagged, w_tok_q.frame_last |-> w_tok_q.valid || w_tok_q.pad, clk_i, rst_ni)

  // Largest |F_f(n)|: at most FingerMaxNonzero weights of magnitude 2 or less.
  localparam logic signed [FW-1:0] FingerMax = FW'(2 * acg_pkg::FingerMaxNonzero);

  function automatic logic finger_values_ok(logic signed [NF-1:0][L-1:0][FW-1:0] values);
    for (int unsigned f = 0; f < NF; f++) begin
      for (int unsigned k = 0; k < L; k++) begin
        if (($signed(values[f][k]) > FingerMax) || ($signed(values[f][k]) < -FingerMax)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction
`endif

endmodule
