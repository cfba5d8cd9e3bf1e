// Carrier NCO of a lane's stage F and the window accounting of the carrier phase: the phase
// theta + k*rate of every sample of the group taken (36-bit sums from multiples registered at
// the slot start; the top bits count the wraps), the phase at the epoch boundary when the code
// generator cuts the group, the whole-cycle count, the phase of a window's first sample, and
// for a window's last group the inputs of its centre phase (win_o: first-sample phase, rate,
// sample count), held until the next window's last group.
// The whole-cycle count is added one cycle late (cycles_q + wrap_q is the count at the group
// start) to keep that add off the cut path. end_* are the NCO state after the slot's last
// group, one cycle after it.
// Latency: win_o and end_* registered, 1 cycle. Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lane_carrier #(
  parameter  acg_pkg::acg_cfg_t Cfg        = acg_pkg::AcgCfgDefault,
  localparam int unsigned       L          = Cfg.lane_samples,
  localparam int unsigned       W          = Cfg.preint_samples / Cfg.lane_samples,
  localparam int unsigned       FrameWidth = (W > 1) ? $clog2(W) : 1,
  localparam int unsigned       CutWidth   = $clog2(L + 1)
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // async reset
  // Slot start: the prepared slot's carrier state
  input logic start_i,  // the prepared slot starts
  input logic [acg_pkg::CarrPhaseWidth-1:0] start_phase_i,  // carrier phase
  input logic [acg_pkg::CarrCycleWidth-1:0] start_cycles_i,  // whole cycles
  input logic [acg_pkg::CarrRateWidth-1:0] start_rate_i,  // carrier rate
  // Stage F group
  input logic take_i,  // a group is taken
  input logic take_null_i,  // nothing of it is used
  input logic [FrameWidth-1:0] frame_pos_i,  // its frame cycle
  input logic win_close_i,  // it is its window's last group
  input logic last_i,  // it is the slot's last group
  input logic cut_i,  // the epoch boundary falls inside it
  input logic [CutWidth-1:0] cut_samples_i,  // samples before the boundary
  // Window centre inputs and the end state
  output acg_lane_pkg::win_phase_t win_o,  // of the last closed window
  output logic [acg_pkg::CarrPhaseWidth-1:0] end_phase_o,  // after the slot's last group
  output logic [acg_pkg::CarrCycleWidth-1:0] end_cycles_o  // whole cycles then
);

  localparam int unsigned PhaseWidth = acg_pkg::CarrPhaseWidth;
  localparam int unsigned CycleWidth = acg_pkg::CarrCycleWidth;
  localparam int unsigned RateWidth = acg_pkg::CarrRateWidth;
  localparam int unsigned CarrSumWidth = PhaseWidth + 4;  // theta + k*rate, k <= 8
  localparam int unsigned WrapWidth = CarrSumWidth - PhaseWidth;
  localparam int unsigned CountWidth = acg_lane_pkg::WinCountWidth;

  typedef logic signed [CarrSumWidth-1:0] carr_sum_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [WrapWidth-1:0] wrap_t;

  phase_t                                    theta_d;
  phase_t                                    theta_q;
  logic                     [CycleWidth-1:0] cycles_d;
  logic                     [CycleWidth-1:0] cycles_q;
  wrap_t                                     wrap_d;
  wrap_t                                     wrap_q;
  carr_sum_t                [           L:0] carr;
  phase_t                                    theta_sel;
  wrap_t                                     wrap_sel;
  carr_sum_t                [         L-1:0] rate_mult;
  carr_sum_t                [         L-1:0] rate_mult_q;
  logic                     [ RateWidth-1:0] rate_q;
  phase_t                                    win_theta_q;
  phase_t                                    win_theta;
  acg_lane_pkg::win_phase_t                  win_d;
  logic                     [  CutWidth-1:0] used;
  phase_t                                    end_theta_q;
  logic                     [CycleWidth-1:0] end_cycles_q;
  wrap_t                                     end_wrap_q;

  // k*rate (signed) with one add or subtract at most (k <= 8).
  function automatic carr_sum_t carr_multiple(int unsigned k, logic [RateWidth-1:0] rate);
    carr_sum_t r1;
    r1 = carr_sum_t'(signed'(rate));
    case (k)
      1:       return r1;
      2:       return r1 <<< 1;
      3:       return (r1 <<< 1) + r1;
      4:       return r1 <<< 2;
      5:       return (r1 <<< 2) + r1;
      6:       return (r1 <<< 2) + (r1 <<< 1);
      7:       return (r1 <<< 3) - r1;
      default: return r1 <<< 3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phase of every sample of the group; the boundary selects the phase at the cut
  // ---------------------------------------------------------------------------------------------
  always_comb begin : phases
    carr[0] = carr_sum_t'({{WrapWidth{1'b0}}, theta_q});
    for (int unsigned k = 1; k <= L; k++) begin
      carr[k] = carr_sum_t'({{WrapWidth{1'b0}}, theta_q}) + rate_mult_q[k-1];
    end
    theta_sel = carr[L][PhaseWidth-1:0];
    wrap_sel  = carr[L][CarrSumWidth-1:PhaseWidth];
    if (cut_i) begin
      for (int unsigned k = 1; k <= L; k++) begin
        if (32'(cut_samples_i) == k) begin
          theta_sel = carr[k][PhaseWidth-1:0];
          wrap_sel  = carr[k][CarrSumWidth-1:PhaseWidth];
        end
      end
    end
    for (int unsigned k = 1; k <= L; k++) begin
      rate_mult[k-1] = carr_multiple(k, start_rate_i);
    end
  end

  always_comb begin : nco_update
    theta_d  = theta_q;
    wrap_d   = '0;
    cycles_d = cycles_q + CycleWidth'(wrap_q);
    if (take_i && !take_null_i) begin
      theta_d = theta_sel;
      wrap_d  = wrap_sel;
    end
    if (start_i) begin
      theta_d  = start_phase_i;
      cycles_d = start_cycles_i;
      wrap_d   = '0;
    end
  end

  `ACG_FFLNR(theta_q, theta_d, take_i || start_i, clk_i)
  `ACG_FFLNR(cycles_q, cycles_d, start_i || (wrap_q != '0), clk_i)
  `ACG_FF(wrap_q, wrap_d, '0, clk_i, rst_ni)
  `ACG_FFLNR(rate_mult_q, rate_mult, start_i, clk_i)
  `ACG_FFLNR(rate_q, start_rate_i, start_i, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Window accounting: the phase of the window's first sample, and at its last group the
  // window's sample count (frame cycles before it times L, plus the samples of this group used)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : window
    win_theta = (frame_pos_i == '0) ? theta_q : win_theta_q;
    used      = CutWidth'(L);
    if (take_null_i) begin
      used = '0;
    end else if (cut_i) begin
      used = cut_samples_i;
    end
    win_d       = '0;
    win_d.theta = win_theta;
    win_d.rate  = rate_q;
    win_d.count = CountWidth'(frame_pos_i) * CountWidth'(L) + CountWidth'(used);
  end

  `ACG_FFLNR(win_theta_q, theta_q, take_i && (frame_pos_i == '0), clk_i)
  `ACG_FFLNR(win_o, win_d, take_i && win_close_i, clk_i)

  // ---------------------------------------------------------------------------------------------
  // NCO state after the slot's last group
  // ---------------------------------------------------------------------------------------------
  `ACG_FFLNR(end_theta_q, take_null_i ? theta_q : theta_sel, last_i, clk_i)
  `ACG_FFLNR(end_cycles_q, cycles_q + CycleWidth'(wrap_q), last_i, clk_i)
  `ACG_FFLNR(end_wrap_q, take_null_i ? '0 : wrap_sel, last_i, clk_i)

  assign end_phase_o  = end_theta_q;
  assign end_cycles_o = end_cycles_q + CycleWidth'(end_wrap_q);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane_samples, L <= 8)
  `ACG_ASSERT_INIT(check_count_width, Cfg.preint_samples < (1 << CountWidth))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // A window never holds more samples than the pre-integration length.
  `ACG_ASSERT(window_count, take_i && win_close_i |-> 32'(win_d.count) <= Cfg.preint_samples,
              clk_i, rst_ni)
  `ACG_ASSERT(take_known, !$isunknown(take_i), clk_i, rst_ni)
`endif

endmodule
