// Gate-level simulation model of the ASAP7 platform macro fakeregfile_128x64 (register file, one read and
// one write port on separate clocks, 128 x 64 bits, bit write mask), under the platform's module
// and pin names (the platform's own model has one-port pins): the shared model
// acg_sim_fakeregfile (rdata_out defined only in the read-clock cycle after a read, a read of a
// word being written returns unknown). Only for simulating a netlist of the ASAP7 mapping;
// synthesis reads the macro from its Liberty view (rtl/tech/asap7/fakeregfile_128x64.sv).
// Latency: 1 cycle. Handshakes: none.
// verilog_lint: waive-start port-name-suffix
`timescale 1ns / 1ps
module fakeregfile_128x64 (
  input  wire        rclk,       // read clock
  input  wire        ren_in,     // read enable
  input  wire [ 6:0] raddr_in,   // read word address
  output wire [63:0] rdata_out,  // read data
  input  wire        wclk,       // write clock
  input  wire        wen_in,     // write enable
  input  wire [ 6:0] waddr_in,   // write word address
  input  wire [63:0] wdata_in,   // write data
  input  wire [63:0] wmask_in    // write bit enables
);

  acg_sim_fakeregfile #(
    .Words   (128),
    .Bits    (64),
    .AddrBits(7)
  ) i_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule
// verilog_lint: waive-stop port-name-suffix
