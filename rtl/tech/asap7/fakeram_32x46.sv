// Port declaration of the ASAP7 platform macro fakeram_32x46 (one-port SRAM, 32 x 46 bits, no
// write mask) for synthesis, where the flow reads the macro as a black box from its Liberty
// view. Not a simulation model: the macro's contents and timing come from the platform; here
// the outputs read as unknown.
// Access: ce_in = 1 at a rising edge of clk performs one access, a write of wd_in when we_in =
// 1, else a read whose word is on rd_out after the edge. Latency: 1 cycle.
// Waivers: a port declaration only, whose inputs reach the macro and not this body; the port
// names are the platform macro's.
// verilator lint_off UNUSEDSIGNAL
// verilog_lint: waive-start port-name-suffix
(* blackbox *)
module fakeram_32x46 (
  input  logic        clk,      // clock
  input  logic        ce_in,    // access enable
  input  logic        we_in,    // 1: write, 0: read
  input  logic [ 4:0] addr_in,  // word address
  input  logic [45:0] wd_in,    // write data
  output logic [45:0] rd_out    // read data
);

  assign rd_out = 'x;

endmodule
// verilog_lint: waive-stop port-name-suffix
// verilator lint_on UNUSEDSIGNAL
