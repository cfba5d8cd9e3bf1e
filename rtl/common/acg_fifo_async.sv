// Asynchronous FIFO: Depth words of data_t from the src_clk_i domain to the dst_clk_i domain,
// gray-coded pointers with one extra bit, split into a source half (write pointer, storage,
// full) and a destination half (read pointer, empty, read multiplexer).
//
// Latency: Stages + 1 to Stages + 2 dst_clk_i edges from the src handshake to dst_valid_o; a
// pop frees its entry for the source Stages + 1 to Stages + 2 src_clk_i edges later.
// Throughput: one word per cycle on each side; sustained at the slower clock when Depth covers
// the pointer round trip, about 2 * (Stages + 2) cycles.
// Reset: each half's flops are reset by its own side's reset only. A reset of either side
// empties the FIFO through the clear handshake of the halves (acg_cdc_clear): the other half
// clears its pointer synchronously, nothing moves until the crossing is linked again; a word
// in flight is lost, none is created, duplicated or torn. src_ready_o and dst_valid_o are low
// while the crossing is not linked, and no output changes between the edges of its own clock.
// test_mode_i (static) bypasses the handshake for scan.
// Asynchronous nets between the halves (all from flops, no logic in front of the crossing):
//   wptr_gray_async  src -> dst  max delay and bit skew of one src_clk_i period
//   rptr_gray_async  dst -> src  max delay and bit skew of one dst_clk_i period
//   data_async       src -> dst  max delay of one dst_clk_i period
//   clr_*_async      clear handshake, max delay of one period of the receiving clock
// Handshakes: valid/ready on both sides.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_fifo_async #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 8,
  parameter int unsigned Stages = 2
) (
  // Source domain
  input logic src_clk_i,  // source clock
  input logic src_rst_ni,  // source reset, asynchronous, active low
  input logic src_valid_i,  // word to write is valid
  output logic src_ready_o,  // FIFO takes the word
  input data_t src_data_i,  // word to write
  // Destination domain
  input logic dst_clk_i,  // destination clock
  input logic dst_rst_ni,  // destination reset, asynchronous, active low
  output logic dst_valid_o,  // a word is available
  input logic dst_ready_i,  // downstream takes the word
  output data_t dst_data_o,  // oldest word
  // Test
  input logic test_mode_i = 1'b0  // scan: clear handshake bypassed (static)
);

  localparam int unsigned PtrWidth = $clog2(Depth) + 1;

  logic  [PtrWidth-1:0] wptr_gray_async;
  logic  [PtrWidth-1:0] rptr_gray_async;
  data_t [   Depth-1:0] data_async;
  logic                 clr_src_req_async;
  logic                 clr_src_ack_async;
  logic                 clr_dst_req_async;
  logic                 clr_dst_ack_async;
  logic                 unused_src_link;
  logic                 unused_dst_link;

  acg_fifo_async_src #(
    .data_t(data_t),
    .Depth (Depth),
    .Stages(Stages)
  ) i_src (
    .src_clk_i        (src_clk_i),
    .src_rst_ni       (src_rst_ni),
    .src_valid_i      (src_valid_i),
    .src_ready_o      (src_ready_o),
    .src_data_i       (src_data_i),
    .test_mode_i      (test_mode_i),
    .src_link_o       (unused_src_link),
    .clr_req_async_o  (clr_src_req_async),
    .clr_ack_async_o  (clr_src_ack_async),
    .clr_req_async_i  (clr_dst_req_async),
    .clr_ack_async_i  (clr_dst_ack_async),
    .rptr_gray_async_i(rptr_gray_async),
    .wptr_gray_async_o(wptr_gray_async),
    .data_async_o     (data_async)
  );

  acg_fifo_async_dst #(
    .data_t(data_t),
    .Depth (Depth),
    .Stages(Stages)
  ) i_dst (
    .dst_clk_i        (dst_clk_i),
    .dst_rst_ni       (dst_rst_ni),
    .dst_valid_o      (dst_valid_o),
    .dst_ready_i      (dst_ready_i),
    .dst_data_o       (dst_data_o),
    .test_mode_i      (test_mode_i),
    .dst_link_o       (unused_dst_link),
    .clr_req_async_o  (clr_dst_req_async),
    .clr_ack_async_o  (clr_dst_ack_async),
    .clr_req_async_i  (clr_src_req_async),
    .clr_ack_async_i  (clr_src_ack_async),
    .wptr_gray_async_i(wptr_gray_async),
    .data_async_i     (data_async),
    .rptr_gray_async_o(rptr_gray_async)
  );

  // ---------------------------------------------------------------------------------------------
  // Parameter checks (repeated in each half)
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_depth_pow2, (Depth >= 4) && ((Depth & (Depth - 1)) == 0))
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

endmodule
