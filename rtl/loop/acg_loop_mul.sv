// Pipelined signed multiplier with a power-of-two scale, shared by the filter's terms
// (doc/units/loop.rst, "Coefficient terms"): res_o = floor(a * b * 2^shift), shift from -64 to
// +63, a left shift when positive and an arithmetic right shift otherwise.
//
// Stage 1 registers the exact product (one multiplier level); stage 2 the scaled product (one
// shifter level). The caller keeps every result within ResWidth bits (the coefficient limits
// of the page), so the left shift never overflows (asserted).
// Latency: 2 cycles (operands in cycle c, res_o during cycle c + 2, for that one cycle).
// Handshakes: none; one product per cycle.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_loop_mul #(
  parameter int unsigned AWidth = 25,  // signed operand a
  parameter int unsigned BWidth = 25,  // signed operand b
  parameter int unsigned ResWidth = 64,  // scaled result
  localparam int unsigned ShWidth = 7,
  localparam int unsigned ProdWidth = AWidth + BWidth
) (
  input  logic                       clk_i,    // core clock
  input  logic                       rst_ni,   // asynchronous reset, active low
  input  logic                       valid_i,  // operands belong to an epoch
  input  logic signed [  AWidth-1:0] a_i,
  input  logic signed [  BWidth-1:0] b_i,
  input  logic signed [ ShWidth-1:0] shift_i,  // scale exponent
  output logic signed [ResWidth-1:0] res_o     // floor(a b 2^shift)
);

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [ResWidth-1:0] res_t;

  prod_t                     prod_q;
  logic signed [ShWidth-1:0] shift_q;
  logic                      valid_q;
  res_t                      res_d;
  res_t                      res_q;

  always_comb begin : scale
    res_t ext;
    ext = res_t'(prod_q);
    if (shift_q[ShWidth-1]) begin
      res_d = ext >>> (-shift_q);
    end else begin
      res_d = ext <<< shift_q;
    end
  end

  `ACG_FFNR(prod_q, prod_t'(a_i) * prod_t'(b_i), clk_i)
  `ACG_FFNR(shift_q, shift_i, clk_i)
  `ACG_FF(valid_q, valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFNR(res_q, res_d, clk_i)

  assign res_o = res_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_widths, (ProdWidth <= ResWidth) && (ResWidth <= 64))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // A left shift keeps the product within ResWidth bits.
  `ACG_ASSERT(no_overflow, valid_q && !shift_q[ShWidth-1] |-> (res_d >>> shift_q) == res_t'(prod_q),
              clk_i, rst_ni)
`endif

endmodule
