// Serial divider of the snapshot unit: q_o = ceil(x / d) for a 48-bit x and a 6-bit d >= 1
// (the band's decimation factor), by restoring division, one quotient bit per cycle.
//
// Sequence: start_i in cycle S takes x_i and d_i. Cycles S+1 .. S+48 form the quotient bits from
// the top, each a 7-bit compare and subtract of the partial remainder; cycle S+49 rounds up
// (quotient + 1 when the remainder is not zero, a 48-bit increment) into the result register.
// Latency: done_o pulses and q_o holds the result from cycle S+50 (q_o holds until the next
// start). One division at a time: start_i only while busy_o is low (asserted).
// Handshakes: none (start_i and done_o are one-cycle pulses).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_snap_div #(
  parameter int unsigned Width = acg_pkg::SampleIdxWidth,
  parameter int unsigned DivWidth = acg_snap_pkg::DecimWidth
) (
  input  logic                clk_i,    // core clock
  input  logic                rst_ni,   // asynchronous reset, active low
  input  logic                start_i,  // take x_i and d_i (pulse)
  input  logic [   Width-1:0] x_i,      // dividend
  input  logic [DivWidth-1:0] d_i,      // divisor, at least 1
  output logic                busy_o,   // a division is running
  output logic                done_o,   // q_o is new (pulse)
  output logic [   Width-1:0] q_o       // ceil(x / d)
);

  localparam int unsigned CntWidth = $clog2(Width + 1);

  logic [CntWidth-1:0] cnt_d;
  logic [CntWidth-1:0] cnt_q;  // quotient bits still to form
  logic                round_d;
  logic                round_q;  // the rounding cycle
  logic                done_d;
  logic [   Width-1:0] dvd_d;
  logic [   Width-1:0] dvd_q;  // dividend bits left, quotient bits formed below them
  logic [DivWidth-1:0] rem_d;
  logic [DivWidth-1:0] rem_q;  // partial remainder, below d
  logic [DivWidth-1:0] div_q;
  logic [  DivWidth:0] trial;
  logic                qbit;
  logic                step;
  logic [   Width-1:0] q_d;

  // -------------------------------------------------------------------------------------------
  // One quotient bit per cycle: shift the next dividend bit into the remainder, subtract d if it
  // fits
  // -------------------------------------------------------------------------------------------
  always_comb begin : divide_step
    step  = cnt_q != '0;
    trial = {rem_q, dvd_q[Width-1]};
    qbit  = trial >= {1'b0, div_q};
    rem_d = rem_q;
    dvd_d = dvd_q;
    if (start_i) begin
      rem_d = '0;
      dvd_d = x_i;
    end else if (step) begin
      rem_d = qbit ? DivWidth'(trial - {1'b0, div_q}) : trial[DivWidth-1:0];
      dvd_d = {dvd_q[Width-2:0], qbit};
    end
  end

  always_comb begin : divide_control
    cnt_d   = cnt_q;
    round_d = 1'b0;
    if (start_i) begin
      cnt_d = CntWidth'(Width);
    end else if (step) begin
      cnt_d   = cnt_q - CntWidth'(1);
      round_d = cnt_q == CntWidth'(1);
    end
    done_d = round_q;
    q_d    = dvd_q + Width'(rem_q != '0);
  end

  // busy_o comes from flops only (start_i may depend on it).
  assign busy_o = (cnt_q != '0) || round_q || done_o;

  `ACG_FF(cnt_q, cnt_d, '0, clk_i, rst_ni)
  `ACG_FF(round_q, round_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(done_o, done_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(dvd_q, dvd_d, start_i || step, clk_i)
  `ACG_FFLNR(rem_q, rem_d, start_i || step, clk_i)
  `ACG_FFLNR(div_q, d_i, start_i, clk_i)
  `ACG_FFLNR(q_o, q_d, round_q, clk_i)

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_widths, (Width >= 2) && (DivWidth >= 1) && (DivWidth < Width))

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(start_known, !$isunknown(start_i), clk_i, rst_ni)
  `ACG_ASSERT(start_when_free, start_i |-> !busy_o, clk_i, rst_ni)
  `ACG_ASSERT(divisor_nonzero, start_i |-> (d_i != '0), clk_i, rst_ni)
  `ACG_ASSERT(remainder_below_divisor, step |-> (rem_q < div_q), clk_i, rst_ni)
  // Simulation-only check of the result against the operands kept from the start: d q - x lies
  // in 0 .. d - 1.
  localparam int unsigned ProdWidth = Width + DivWidth;
  logic [    Width-1:0] chk_x_q;
  logic [ProdWidth-1:0] chk_prod;
  logic [ProdWidth-1:0] chk_x;
  logic [ProdWidth-1:0] chk_d;
  `ACG_FFLNR(chk_x_q, x_i, start_i, clk_i)
  assign chk_x    = ProdWidth'(chk_x_q);
  assign chk_d    = ProdWidth'(div_q);
  assign chk_prod = ProdWidth'(q_o) * chk_d;
  `ACG_ASSERT(result_is_ceiling, done_o |-> (chk_prod >= chk_x) && (chk_prod - chk_x < chk_d),
              clk_i, rst_ni)
`endif

endmodule
