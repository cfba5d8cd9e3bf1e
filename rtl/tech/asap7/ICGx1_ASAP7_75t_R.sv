// Port declaration of the ASAP7 integrated clock-gate cell ICGx1_ASAP7_75t_R for synthesis and
// lint of the ASAP7 mapping, where the flow reads the cell from its Liberty view (the flow
// black-boxes every Liberty cell name). Not a simulation model: a netlist simulates with the
// platform's standard-cell Verilog.
// Function (Liberty: latch_posedge_precontrol): a latch transparent while CLK is low holds
// ENA | SE; GCLK = CLK & latched value. Latency: the enable acts from the next rising edge.
// Waivers: a port declaration only, whose inputs reach the cell and not this body; the port
// names are the platform cell's.
// verilator lint_off UNUSEDSIGNAL
// verilog_lint: waive-start port-name-suffix
(* blackbox *)
module ICGx1_ASAP7_75t_R (
  output logic GCLK,  // gated clock
  input  logic ENA,   // functional enable
  input  logic SE,    // test enable (scan)
  input  logic CLK    // clock
);

  assign GCLK = 1'b0;

endmodule
// verilog_lint: waive-stop port-name-suffix
// verilator lint_on UNUSEDSIGNAL
