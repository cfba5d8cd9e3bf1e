// Asynchronous FIFO, destination half: read pointer, empty flag and read multiplexer in the
// dst_clk_i domain.
//
// Latency: dst_valid_o rises Stages + 1 to Stages + 2 dst_clk_i edges after the src handshake
// that stored the word. Throughput: one word per dst_clk_i cycle while not empty.
// Empty flag: the gray read pointer equal to the write pointer synchronized from the source
// half (Stages + 1 flops); dst_valid_o (linked and not empty) is decoded from flops of this
// domain only. dst_data_o is the storage entry at the read pointer, read from the source half's
// flops: an entry is written on the src edge that advances the write pointer and is used here
// at least Stages + 1 dst_clk_i periods later, the source rewrites it only after the read
// pointer has passed it and crossed, and storage is not reset.
// Reset: the flops of this half are reset by dst_rst_ni only. A reset of the source half
// arrives through the clear handshake (acg_cdc_clear): dst_valid_o falls at a dst_clk_i edge
// and the read pointer is cleared synchronously; no output changes between the edges of
// dst_clk_i, whichever side is reset.
// Asynchronous nets (from flops, no logic in front of the crossing):
//   rptr_gray_async_o  to src    max delay and bit skew of one dst_clk_i period
//   wptr_gray_async_i  from src  synchronized here (launched by src_clk_i flops)
//   data_async_i       from src  storage flops: max delay of one dst_clk_i period
//   clr_*_async        clear handshake with the source half (acg_cdc_clear)
// Handshakes: valid/ready on the destination side.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_fifo_async_dst #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 8,
  parameter int unsigned Stages = 2,
  localparam int unsigned PtrWidth = $clog2(Depth) + 1
) (
  // Destination domain
  input  logic                 dst_clk_i,          // destination clock
  input  logic                 dst_rst_ni,         // destination reset, asynchronous, active low
  output logic                 dst_valid_o,        // a word is available
  input  logic                 dst_ready_i,        // downstream takes the word
  output data_t                dst_data_o,         // oldest word
  input  logic                 test_mode_i,        // scan: clear handshake bypassed (static)
  output logic                 dst_link_o,         // the crossing is linked
  // Clear handshake with the source half (asynchronous)
  output logic                 clr_req_async_o,    // this half was reset
  output logic                 clr_ack_async_o,    // this half saw the other's request
  input  logic                 clr_req_async_i,    // the source half was reset
  input  logic                 clr_ack_async_i,    // the source half saw this request
  // To the source half (asynchronous)
  output logic  [PtrWidth-1:0] rptr_gray_async_o,  // read pointer, gray code
  // From the source half (asynchronous)
  input  logic  [PtrWidth-1:0] wptr_gray_async_i,  // write pointer, gray code
  input  data_t [   Depth-1:0] data_async_i        // storage, entry i at [i]
);

  localparam int unsigned AddrWidth = PtrWidth - 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // Clear handshake
  logic clear;
  logic link;
  // Read pointer in binary and gray code, and the synchronized write pointer
  ptr_t rptr_bin_d;
  ptr_t rptr_bin_q;
  ptr_t rptr_gray_d;
  ptr_t rptr_gray_q;
  ptr_t wptr_gray_sync;
  logic pop;

  // ---------------------------------------------------------------------------------------------
  // Clear handshake with the source half
  // ---------------------------------------------------------------------------------------------
  acg_cdc_clear #(
    .Stages(Stages)
  ) i_clear (
    .clk_i      (dst_clk_i),
    .rst_ni     (dst_rst_ni),
    .test_mode_i(test_mode_i),
    .req_async_o(clr_req_async_o),
    .ack_async_o(clr_ack_async_o),
    .req_async_i(clr_req_async_i),
    .ack_async_i(clr_ack_async_i),
    .clear_o    (clear),
    .link_o     (link)
  );

  assign dst_link_o = link;

  // ---------------------------------------------------------------------------------------------
  // Write pointer synchronizer and empty flag
  // ---------------------------------------------------------------------------------------------
  acg_sync #(
    .Width (PtrWidth),
    .Stages(Stages + 1)
  ) i_wptr_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (wptr_gray_async_i),
    .q_o   (wptr_gray_sync)
  );

  // Two assignments, not one block: dst_valid_o must not depend on dst_ready_i, not even in a
  // simulator's view of a block (a reader whose ready follows valid would close a false loop).
  assign dst_valid_o = link && (rptr_gray_q != wptr_gray_sync);
  assign pop         = dst_valid_o && dst_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Read pointer: binary for addressing, gray registered for the crossing; cleared while the
  // source half is being reset
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_pointer
    rptr_bin_d = rptr_bin_q + ptr_t'(pop);
    if (clear) begin
      rptr_bin_d = '0;
    end
    rptr_gray_d = rptr_bin_d ^ (rptr_bin_d >> 1);
  end

  `ACG_FF(rptr_bin_q, rptr_bin_d, '0, dst_clk_i, dst_rst_ni)
  `ACG_FF(rptr_gray_q, rptr_gray_d, '0, dst_clk_i, dst_rst_ni)

  assign rptr_gray_async_o = rptr_gray_q;
  assign dst_data_o        = data_async_i[rptr_bin_q[AddrWidth-1:0]];

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_depth_pow2, (Depth >= 4) && ((Depth & (Depth - 1)) == 0))
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions (the pointer relations hold while linked)
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // Synchronized write pointer converted back to binary, and the words in the FIFO as seen
  // from the destination side.
  ptr_t wptr_bin_sync;
  ptr_t fill_level;
  logic linked_q;

  always_comb begin : gray_to_bin
    wptr_bin_sync = wptr_gray_sync;
    for (int unsigned shift = 1; shift < PtrWidth; shift++) begin
      wptr_bin_sync = wptr_bin_sync ^ (wptr_gray_sync >> shift);
    end
    fill_level = wptr_bin_sync - rptr_bin_q;
  end

  `ACG_FF(linked_q, link, 1'b0, dst_clk_i, dst_rst_ni)

  `ACG_ASSERT(dst_ready_known, dst_valid_o |-> !$isunknown(dst_ready_i), dst_clk_i, dst_rst_ni)
  // Valid and data hold until the pop, unless the source side is reset (clear).
  `ACG_ASSERT(dst_valid_held, dst_valid_o && !dst_ready_i |=> dst_valid_o || clear, dst_clk_i,
              dst_rst_ni)
  `ACG_ASSERT(dst_data_stable, dst_valid_o && !dst_ready_i |=> $stable(dst_data_o) || clear,
              dst_clk_i, dst_rst_ni)
  // No underflow: a pop needs a word, and the level seen here never exceeds Depth.
  `ACG_ASSERT(no_underflow, pop |-> (fill_level != '0), dst_clk_i, dst_rst_ni)
  `ACG_ASSERT(fill_in_range, link |-> 32'(fill_level) <= Depth, dst_clk_i, dst_rst_ni)
  // The crossing pointer is the gray code of the binary one and moves by one bit at a time,
  // except at the clear.
  `ACG_ASSERT(rptr_gray_matches, rptr_gray_q == (rptr_bin_q ^ (rptr_bin_q >> 1)), dst_clk_i,
              dst_rst_ni)
  `ACG_ASSERT(rptr_gray_one_bit, !$past(clear) |-> $onehot0(rptr_gray_q ^ $past(rptr_gray_q)),
              dst_clk_i, dst_rst_ni)
  // The synchronized write pointer never moves backwards: the level only drops by a pop.
  `ACG_ASSERT(wptr_forward, link && linked_q |-> fill_level + ptr_t'($past(pop)) >= $past
                            (fill_level), dst_clk_i, dst_rst_ni)
  `ACG_COVER(cover_last_word_popped, pop && (fill_level == ptr_t'(1)), dst_clk_i, dst_rst_ni)
`endif

endmodule
