// Behavioural 1R1W RAM with a write clock and a read clock: Words x DataWidth, no write mask.
//
// Write port: wr_req_i at a rising edge of wr_clk_i stores wr_data_i at wr_addr_i. Read port:
// rd_req_i at a rising edge of rd_clk_i loads rd_data_o with the word at rd_addr_i, which it
// then holds until the next read (the wrapper promises only the cycle after the read).
// Read latency: 1 rd_clk_i cycle. The array has no reset and no initial value: a word reads as
// unknown until written. The caller keeps reads and writes of one address apart (the
// wrapper's access rule). Handshakes: none.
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

  logic [DataWidth-1:0] mem_q     [Words];
  logic [DataWidth-1:0] rd_data_q;

  `ACG_FFLNR(mem_q[wr_addr_i], wr_data_i, wr_req_i, wr_clk_i)
  `ACG_FFLNR(rd_data_q, mem_q[rd_addr_i], rd_req_i, rd_clk_i)

  assign rd_data_o = rd_data_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_words, Words >= 2)
  `ACG_ASSERT_INIT(check_data_width, DataWidth >= 1)

endmodule
