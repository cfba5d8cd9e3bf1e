// ASAP7 1R1W RAM with a write clock and a read clock: Words x DataWidth, no write mask; same
// ports and latency as the behavioural model.
// Every size maps to fakeregfile macros, whose read and write ports have clocks of their own:
// fakeregfile_32x46 up to 32 words, fakeregfile_64x64 up to 64, fakeregfile_128x64 up to 128,
// in column tiles of the macro width (the pad bits of the last tile are written as 0 and not
// read). No flop array: a write goes to the macro at its wr_clk_i edge, a read at its rd_clk_i
// edge. The macros do not define a read and a write of one address at once; the wrapper's
// access rule (acg_ram_2clk) keeps them apart, so no pending-write register is needed.
// Read latency: 1 rd_clk_i cycle; rd_data_o is the macro output, defined in the cycle after a
// read (the wrapper's contract). An address at or beyond Words is not decoded (the wrapper
// asserts against it). Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_tech_ram_2clk #(
  parameter  int unsigned Words     = 16,
  parameter  int unsigned DataWidth = 32,
  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
  // Write port
  input  logic                 wr_clk_i,   // write clock
  input  logic                 wr_req_i,   // write request
  input  logic [AddrWidth-1:0] wr_addr_i,  // write word address
  input  logic [DataWidth-1:0] wr_data_i,  // write data
  // Read port
  input  logic                 rd_clk_i,   // read clock
  input  logic                 rd_req_i,   // read request
  input  logic [AddrWidth-1:0] rd_addr_i,  // read word address
  output logic [DataWidth-1:0] rd_data_o   // read data, one read-clock cycle after the request
);

  // Macro shape: fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64.
  localparam int unsigned MacroWords = (Words <= 32) ? 32 : ((Words <= 64) ? 64 : 128);
  localparam int unsigned MacroBits = (Words <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned ColTiles = (DataWidth + MacroBits - 1) / MacroBits;
  localparam int unsigned PadWidth = ColTiles * MacroBits;

  typedef logic [MacroAddrWidth-1:0] macro_addr_t;

  macro_addr_t                wr_macro_addr;
  macro_addr_t                rd_macro_addr;
  logic        [PadWidth-1:0] wr_data_pad;
  // Waiver: the pad bits of the last column tile above DataWidth are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic        [PadWidth-1:0] rd_data_pad;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin : address_and_pad
    wr_macro_addr              = macro_addr_t'(wr_addr_i);
    rd_macro_addr              = macro_addr_t'(rd_addr_i);
    wr_data_pad                = '0;
    wr_data_pad[DataWidth-1:0] = wr_data_i;
  end

  for (genvar col = 0; col < ColTiles; col++) begin : gen_col
    if (MacroWords == 32) begin : gen_32x46
      fakeregfile_32x46 i_macro (
        .rclk     (rd_clk_i),
        .ren_in   (rd_req_i),
        .raddr_in (rd_macro_addr),
        .rdata_out(rd_data_pad[col*MacroBits+:MacroBits]),
        .wclk     (wr_clk_i),
        .wen_in   (wr_req_i),
        .waddr_in (wr_macro_addr),
        .wdata_in (wr_data_pad[col*MacroBits+:MacroBits]),
        .wmask_in ({MacroBits{1'b1}})
      );
    end else if (MacroWords == 64) begin : gen_64x64
      fakeregfile_64x64 i_macro (
        .rclk     (rd_clk_i),
        .ren_in   (rd_req_i),
        .raddr_in (rd_macro_addr),
        .rdata_out(rd_data_pad[col*MacroBits+:MacroBits]),
        .wclk     (wr_clk_i),
        .wen_in   (wr_req_i),
        .waddr_in (wr_macro_addr),
        .wdata_in (wr_data_pad[col*MacroBits+:MacroBits]),
        .wmask_in ({MacroBits{1'b1}})
      );
    end else begin : gen_128x64
      fakeregfile_128x64 i_macro (
        .rclk     (rd_clk_i),
        .ren_in   (rd_req_i),
        .raddr_in (rd_macro_addr),
        .rdata_out(rd_data_pad[col*MacroBits+:MacroBits]),
        .wclk     (wr_clk_i),
        .wen_in   (wr_req_i),
        .waddr_in (wr_macro_addr),
        .wdata_in (wr_data_pad[col*MacroBits+:MacroBits]),
        .wmask_in ({MacroBits{1'b1}})
      );
    end
  end

  assign rd_data_o = rd_data_pad[DataWidth-1:0];

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_words, (Words >= 2) && (Words <= 128))
  `ACG_ASSERT_INIT(check_data_width, DataWidth >= 1)

endmodule
