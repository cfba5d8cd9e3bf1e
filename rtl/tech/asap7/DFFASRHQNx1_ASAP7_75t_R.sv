// Port declaration of the ASAP7 standard cell DFFASRHQNx1_ASAP7_75t_R (rising-edge flop with
// asynchronous reset and set, inverted output) for synthesis and lint of the ASAP7 mapping,
// where the flow reads the cell from its Liberty view (the flow black-boxes every Liberty cell
// name). Not a simulation model: a netlist simulates with the platform's standard-cell Verilog.
// Function: QN = !D after a rising edge of CLK; RESETN = 0 forces QN = 1 (Q = 0), SETN = 0
// forces QN = 0 (Q = 1), both asynchronous. Latency: 1 cycle.
// Waivers: a port declaration only, whose inputs reach the cell and not this body; the port
// names are the platform cell's.
// verilator lint_off UNUSEDSIGNAL
// verilog_lint: waive-start port-name-suffix
(* blackbox *)
module DFFASRHQNx1_ASAP7_75t_R (
  output logic QN,      // inverted state
  input  logic D,       // data
  input  logic RESETN,  // asynchronous reset to Q = 0, active low
  input  logic SETN,    // asynchronous set to Q = 1, active low
  input  logic CLK      // clock
);

  assign QN = 1'bx;

endmodule
// verilog_lint: waive-stop port-name-suffix
// verilator lint_on UNUSEDSIGNAL
