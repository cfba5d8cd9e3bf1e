// ASAP7 synchronizer cell: a chain of Stages DFFASRHQNx1_ASAP7_75t_R flops for one bit, reset
// to ResetValue asynchronously; the same ports and latency as the behavioural model.
//
// Latency: a level on d_i stable across a rising edge of clk_i reaches q_o after Stages rising
// edges. The cell has an inverted output only, so each flop takes the previous flop's QN: stage
// k holds d (k odd) or its complement (k even), and its reset or set pin gives it the reset
// state of that polarity; an odd chain ends in an inverter after the last flop. No logic sits
// between two flops of the chain.
// The flops are instances of the platform cell with the keep and dont_touch attributes: Yosys
// keeps them as they are (no merge, retiming or removal), and they carry the instance names
// gen_stage[k].i_stage that the layout flow looks for: it sets the net between two stages
// dont_touch, so no step buffers between them (integration guide, "Synchronizers and clock
// gates").
// Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_tech_sync #(
  parameter int unsigned Stages     = 2,
  parameter logic        ResetValue = 1'b0
) (
  input  logic clk_i,   // destination clock
  input  logic rst_ni,  // asynchronous reset of the destination domain, active low
  input  logic d_i,     // asynchronous input
  output logic q_o      // synchronized output
);

  // QN of each stage; stage k (from 1) holds d_i delayed k edges, complemented when k is odd.
  logic [  Stages:1] stage_qn;
  logic [Stages-1:0] stage_d;  // D of stage k + 1

  assign stage_d[0] = d_i;

  for (genvar k = 1; k <= Stages; k++) begin : gen_stage
    // Reset state of QN: the complement of ResetValue for odd stages, ResetValue for even ones.
    localparam logic QnReset = (k % 2 == 1) ? !ResetValue : ResetValue;
    logic reset_n;
    logic set_n;

    assign reset_n = QnReset ? rst_ni : 1'b1;
    assign set_n   = QnReset ? 1'b1 : rst_ni;

    (* keep, dont_touch *)
    DFFASRHQNx1_ASAP7_75t_R i_stage (
      .QN    (stage_qn[k]),
      .D     (stage_d[k-1]),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk_i)
    );

    if (k < Stages) begin : gen_next
      assign stage_d[k] = stage_qn[k];
    end
  end

  if (Stages % 2 == 0) begin : gen_even
    assign q_o = stage_qn[Stages];
  end else begin : gen_odd
    assign q_o = !stage_qn[Stages];
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

endmodule
