// Behavioural one-port synchronous RAM: Words x DataWidth, write mask of MaskWidth lanes.
//
// One access per cycle on req_i: a write (we_i = 1) stores the lanes of wdata_i whose wmask_i
// bit is set; a read (we_i = 0) loads rdata_o at the next rising edge. Read latency: 1 cycle.
// ReadHold = 1: rdata_o holds its value until the next read; a write cycle leaves it unchanged.
// ReadHold = 0: rdata_o is defined from the cycle after a read until a write of its lane; the
// word of a lane is not defined after the edge of such a write (a macro output after a write),
// and this model then shows the inverted word, so that a caller that uses it reads a wrong value.
// The array has no reset and no initial value: a word reads as unknown until written. An
// address at or beyond Words is ignored on a write and reads as unknown (the wrapper asserts
// against it). rst_ni is unused here; it is on the port list for the technology mappings.
// Handshakes: none; the caller owns the one-access-per-cycle rule.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_tech_ram_1p #(
  parameter int unsigned Words = 64,
  parameter int unsigned DataWidth = 32,
  parameter int unsigned MaskWidth = 1,
  parameter bit ReadHold = 1'b1,  // read word held across writes (header)
  localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic                 clk_i,    // clock
  input  logic                 rst_ni,   // asynchronous reset, active low (unused)
  // Access port
  input  logic                 req_i,    // access request
  input  logic                 we_i,     // 1: write, 0: read
  input  logic [AddrWidth-1:0] addr_i,   // word address
  input  logic [DataWidth-1:0] wdata_i,  // write data
  input  logic [MaskWidth-1:0] wmask_i,  // write lane enables
  output logic [DataWidth-1:0] rdata_o   // read data, one cycle after the read request
);

  localparam int unsigned LaneWidth = DataWidth / MaskWidth;

  logic read_en;
  logic write_en;
  logic unused_rst_n;

  assign read_en      = req_i && !we_i;
  assign write_en     = req_i && we_i;
  assign unused_rst_n = rst_ni;

  // Each write-mask lane is a RAM of its own, so every lane has one array with one writer.
  for (genvar lane = 0; lane < MaskWidth; lane++) begin : gen_lane
    logic [LaneWidth-1:0] mem_q      [Words];
    logic [LaneWidth-1:0] rdata_d;
    logic [LaneWidth-1:0] rdata_q;
    logic                 lane_write;
    logic                 rdata_load;

    // Without ReadHold a write of the lane spoils the read word (header).
    always_comb begin : read_word
      lane_write = write_en && wmask_i[lane];
      rdata_d    = mem_q[addr_i];
      rdata_load = read_en;
      if (!ReadHold && lane_write) begin
        rdata_d    = ~rdata_q;
        rdata_load = 1'b1;
      end
    end

    `ACG_FFLNR(mem_q[addr_i], wdata_i[lane*LaneWidth+:LaneWidth], lane_write, clk_i)
    `ACG_FFLNR(rdata_q, rdata_d, rdata_load, clk_i)

    assign rdata_o[lane*LaneWidth+:LaneWidth] = rdata_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_words, Words >= 2)
  `ACG_ASSERT_INIT(check_data_width, DataWidth >= 1)
  `ACG_ASSERT_INIT(check_mask_width, (MaskWidth >= 1) && (MaskWidth <= DataWidth))
  `ACG_ASSERT_INIT(check_mask_lanes, (DataWidth % MaskWidth) == 0)

endmodule
