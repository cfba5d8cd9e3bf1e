// 1R1W RAM wrapper with a write clock and a read clock: Words x DataWidth, no write mask; the
// array comes from the technology directory chosen by the file list.
//
// Write port (wr_clk_i): wr_req_i writes wr_data_i at wr_addr_i. Read port (rd_clk_i):
// rd_req_i reads rd_addr_i; read latency one rd_clk_i cycle, and rd_data_o is defined in that
// cycle only (a mapping may change it afterwards). The array is not reset.
// Access rule, kept by the caller (the ports are not arbitrated): an address is never read
// while its write is in progress or within one period of the other clock around it; an
// asynchronous FIFO meets it, reading a word only after its address has crossed and rewriting
// it only after the read has crossed back.
// Handshakes: none. rst_wr_ni and rst_rd_ni only qualify the assertions and reach the mapping.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_ram_2clk #(
  parameter  int unsigned Words     = 16,
  parameter  int unsigned DataWidth = 32,
  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
  // Write port
  input  logic                 wr_clk_i,   // write clock
  input  logic                 wr_rst_ni,  // write-side reset, active low (assertions only)
  input  logic                 wr_req_i,   // write request
  input  logic [AddrWidth-1:0] wr_addr_i,  // write word address
  input  logic [DataWidth-1:0] wr_data_i,  // write data
  // Read port
  input  logic                 rd_clk_i,   // read clock
  input  logic                 rd_rst_ni,  // read-side reset, active low (assertions only)
  input  logic                 rd_req_i,   // read request
  input  logic [AddrWidth-1:0] rd_addr_i,  // read word address
  output logic [DataWidth-1:0] rd_data_o   // read data, in the read-clock cycle after rd_req_i
);

  acg_tech_ram_2clk #(
    .Words    (Words),
    .DataWidth(DataWidth)
  ) i_tech_ram (
    .wr_clk_i (wr_clk_i),
    .wr_req_i (wr_req_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_data_i),
    .rd_clk_i (rd_clk_i),
    .rd_req_i (rd_req_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_words, (Words >= 2) && (Words <= 128))
  `ACG_ASSERT_INIT(check_data_width, DataWidth >= 1)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(wr_known, !$isunknown(wr_req_i) && (!wr_req_i || !$isunknown(wr_addr_i)), wr_clk_i,
              wr_rst_ni)
  `ACG_ASSERT(rd_known, !$isunknown(rd_req_i) && (!rd_req_i || !$isunknown(rd_addr_i)), rd_clk_i,
              rd_rst_ni)
  `ACG_ASSERT(wr_addr_in_range, wr_req_i |-> (32'(wr_addr_i) < Words), wr_clk_i, wr_rst_ni)
  `ACG_ASSERT(rd_addr_in_range, rd_req_i |-> (32'(rd_addr_i) < Words), rd_clk_i, rd_rst_ni)
`else
  logic unused_rst_n;
  assign unused_rst_n = wr_rst_ni ^ rd_rst_ni;
`endif

endmodule
