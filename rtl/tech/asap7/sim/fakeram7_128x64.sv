// Gate-level simulation model of the ASAP7 platform macro fakeram7_128x64 (one-port SRAM, 128 x 64 bits,
// no write mask), under the platform's module and pin names: the shared model acg_sim_fakeram
// (one access per rising edge, rd_out defined only in the cycle after a read, a write replaces
// the word, unknown controls corrupt the array). Only for simulating a netlist of the ASAP7
// mapping; synthesis reads the macro from its Liberty view (rtl/tech/asap7/fakeram7_128x64.sv).
// Latency: 1 cycle. Handshakes: none.
// verilog_lint: waive-start port-name-suffix
`timescale 1ns / 1ps
module fakeram7_128x64 (
  input  wire        clk,      // clock
  input  wire        ce_in,    // access enable
  input  wire        we_in,    // 1: write, 0: read
  input  wire [ 6:0] addr_in,  // word address
  input  wire [63:0] wd_in,    // write data
  output wire [63:0] rd_out    // read data
);

  acg_sim_fakeram #(
    .Words   (128),
    .Bits    (64),
    .AddrBits(7)
  ) i_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
// verilog_lint: waive-stop port-name-suffix
