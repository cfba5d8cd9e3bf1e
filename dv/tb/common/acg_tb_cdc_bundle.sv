// Test harness of acg_cdc_bundle: a DataWidth-bit payload and two harness clocks, "src_clk" and
// "dst_clk", whose periods and phases come from plusargs (see acg_tb_clk_gen).
module acg_tb_cdc_bundle #(
  parameter int unsigned DataWidth = 16,  // payload width
  parameter int unsigned Stages    = 2    // synchronizer stages
) (
  input  logic                 src_rst_ni,   // source reset, active low
  input  logic                 src_valid_i,  // input stream (src_clk)
  output logic                 src_ready_o,
  input  logic [DataWidth-1:0] src_data_i,
  input  logic                 dst_rst_ni,   // destination reset, active low
  output logic                 dst_valid_o,  // one-cycle pulse per word (dst_clk)
  output logic [DataWidth-1:0] dst_data_o    // last word transferred
);

  typedef logic [DataWidth-1:0] data_t;

  logic src_clk;
  logic dst_clk;
  // The clear outputs are not brought out: a test sees a clear in src_ready_o and dst_valid_o.
  logic unused_src_clear;
  logic unused_dst_clear;

  acg_tb_clk_gen #(.Name("src_clk")) u_src_clk_gen (.clk_o(src_clk));
  acg_tb_clk_gen #(.Name("dst_clk")) u_dst_clk_gen (.clk_o(dst_clk));

  acg_cdc_bundle #(
    .data_t(data_t),
    .Stages(Stages)
  ) u_dut (
    .src_clk_i  (src_clk),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (src_data_i),
    .src_clear_o(unused_src_clear),
    .dst_clk_i  (dst_clk),
    .dst_rst_ni (dst_rst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_data_o (dst_data_o),
    .dst_clear_o(unused_dst_clear)
  );

endmodule
