// ASAP7 clock gate: the platform's integrated clock-gate cell ICGx1_ASAP7_75t_R (a latch
// transparent while clk_i is low and an AND gate, Liberty latch_posedge_precontrol); the same
// ports and behaviour as the behavioural model.
//
// Latency: an enable change seen while clk_i is low takes effect at the next rising edge of
// clk_i; changing en_i while clk_i is high has no effect until clk_i falls. test_en_i (the
// cell's SE pin) forces the clock on, for scan. The clock-gating check of the cell applies to
// en_i, which comes from a flop of clk_i.
// The instance carries the keep and dont_touch attributes so that synthesis keeps the cell
// (the platform lists ICG cells as dont_use for its own mapping; this instance is deliberate).
// Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_tech_clk_gate (
  input  logic clk_i,      // free-running clock
  input  logic en_i,       // functional enable, from logic clocked by clk_i
  input  logic test_en_i,  // test enable, forces the clock on
  output logic clk_o       // gated clock
);

  (* keep, dont_touch *)
  ICGx1_ASAP7_75t_R i_icg (
    .GCLK(clk_o),
    .ENA (en_i),
    .SE  (test_en_i),
    .CLK (clk_i)
  );

endmodule
