// Asynchronous FIFO, source half: write pointer, storage and full flag in the src_clk_i domain.
//
// Latency: a word is stored at the src handshake edge; the destination half sees it Stages + 1
// to Stages + 2 dst_clk_i edges later. Throughput: one word per src_clk_i cycle while not full.
// Full flag: the write pointer in gray code against the read pointer synchronized from the
// destination half (Stages + 1 flops). The pointers carry one bit more than the address, so
// full (top two bits differ, rest equal) and empty (equal) are told apart. src_ready_o is low
// while full and while the crossing is not linked.
// Reset: the flops of this half are reset by src_rst_ni only. A reset of the destination half
// arrives through the clear handshake (acg_cdc_clear): the write pointer is cleared
// synchronously and nothing is accepted until the crossing is linked again.
// Asynchronous nets (from flops, no logic in front of the crossing):
//   wptr_gray_async_o  to dst    max delay and bit skew of one src_clk_i period
//   rptr_gray_async_i  from dst  synchronized here (launched by dst_clk_i flops)
//   data_async_o       to dst    storage flops, read by the dst multiplexer: max delay of one
//                                dst_clk_i period
//   clr_*_async        clear handshake with the destination half (acg_cdc_clear)
// Handshakes: valid/ready on the source side.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_fifo_async_src #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 8,
  parameter int unsigned Stages = 2,
  localparam int unsigned PtrWidth = $clog2(Depth) + 1
) (
  // Source domain
  input  logic                 src_clk_i,          // source clock
  input  logic                 src_rst_ni,         // source reset, asynchronous, active low
  input  logic                 src_valid_i,        // word to write is valid
  output logic                 src_ready_o,        // FIFO takes the word
  input  data_t                src_data_i,         // word to write
  input  logic                 test_mode_i,        // scan: clear handshake bypassed (static)
  output logic                 src_link_o,         // the crossing is linked
  // Clear handshake with the destination half (asynchronous)
  output logic                 clr_req_async_o,    // this half was reset
  output logic                 clr_ack_async_o,    // this half saw the other's request
  input  logic                 clr_req_async_i,    // the destination half was reset
  input  logic                 clr_ack_async_i,    // the destination half saw this request
  // From the destination half (asynchronous)
  input  logic  [PtrWidth-1:0] rptr_gray_async_i,  // read pointer, gray code
  // To the destination half (asynchronous)
  output logic  [PtrWidth-1:0] wptr_gray_async_o,  // write pointer, gray code
  output data_t [   Depth-1:0] data_async_o        // storage, entry i at [i]
);

  localparam int unsigned AddrWidth = PtrWidth - 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // Clear handshake
  logic clear;
  logic link;
  // Write pointer in binary and gray code, the synchronized read pointer, and the write pointer
  // value at which the FIFO is full
  ptr_t wptr_bin_d;
  ptr_t wptr_bin_q;
  ptr_t wptr_gray_d;
  ptr_t wptr_gray_q;
  ptr_t rptr_gray_sync;
  ptr_t full_gray;
  logic full;
  logic push;
  data_t mem_q[Depth];

  // ---------------------------------------------------------------------------------------------
  // Clear handshake with the destination half
  // ---------------------------------------------------------------------------------------------
  acg_cdc_clear #(
    .Stages(Stages)
  ) i_clear (
    .clk_i      (src_clk_i),
    .rst_ni     (src_rst_ni),
    .test_mode_i(test_mode_i),
    .req_async_o(clr_req_async_o),
    .ack_async_o(clr_ack_async_o),
    .req_async_i(clr_req_async_i),
    .ack_async_i(clr_ack_async_i),
    .clear_o    (clear),
    .link_o     (link)
  );

  assign src_link_o = link;

  // ---------------------------------------------------------------------------------------------
  // Read pointer synchronizer and full flag
  // ---------------------------------------------------------------------------------------------
  acg_sync #(
    .Width (PtrWidth),
    .Stages(Stages + 1)
  ) i_rptr_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (rptr_gray_async_i),
    .q_o   (rptr_gray_sync)
  );

  // Full when the write pointer is one lap ahead: in gray code the top two bits are inverted.
  always_comb begin : full_flag
    full_gray   = {~rptr_gray_sync[PtrWidth-1-:2], rptr_gray_sync[PtrWidth-3:0]};
    full        = (wptr_gray_q == full_gray);
    src_ready_o = link && !full;
    push        = src_valid_i && src_ready_o;
  end

  // ---------------------------------------------------------------------------------------------
  // Write pointer: binary for addressing, gray registered for the crossing; cleared while the
  // destination half is being reset
  // ---------------------------------------------------------------------------------------------
  always_comb begin : write_pointer
    wptr_bin_d = wptr_bin_q + ptr_t'(push);
    if (clear) begin
      wptr_bin_d = '0;
    end
    wptr_gray_d = wptr_bin_d ^ (wptr_bin_d >> 1);
  end

  `ACG_FF(wptr_bin_q, wptr_bin_d, '0, src_clk_i, src_rst_ni)
  `ACG_FF(wptr_gray_q, wptr_gray_d, '0, src_clk_i, src_rst_ni)

  assign wptr_gray_async_o = wptr_gray_q;

  // ---------------------------------------------------------------------------------------------
  // Storage: one enabled register per entry; the destination half multiplexes the entries
  // ---------------------------------------------------------------------------------------------
  for (genvar entry = 0; entry < Depth; entry++) begin : gen_entry
    logic write_en;

    assign write_en = push && (wptr_bin_q[AddrWidth-1:0] == AddrWidth'(entry));

    `ACG_FFLNR(mem_q[entry], src_data_i, write_en, src_clk_i)

    assign data_async_o[entry] = mem_q[entry];
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_depth_pow2, (Depth >= 4) && ((Depth & (Depth - 1)) == 0))
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions (the pointer relations hold while linked: a synchronized pointer is meaningful
  // only then)
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  // Synchronized read pointer converted back to binary, and the words in the FIFO as seen from
  // the source side.
  ptr_t rptr_bin_sync;
  ptr_t fill_level;
  logic linked_q;

  always_comb begin : gray_to_bin
    rptr_bin_sync = rptr_gray_sync;
    for (int unsigned shift = 1; shift < PtrWidth; shift++) begin
      rptr_bin_sync = rptr_bin_sync ^ (rptr_gray_sync >> shift);
    end
    fill_level = wptr_bin_q - rptr_bin_sync;
  end

  `ACG_FF(linked_q, link, 1'b0, src_clk_i, src_rst_ni)

  `ACG_ASSERT(src_valid_known, !$isunknown(src_valid_i), src_clk_i, src_rst_ni)
  `ACG_ASSUME(src_valid_held, src_valid_i && !src_ready_o |=> src_valid_i, src_clk_i, src_rst_ni)
  `ACG_ASSUME(src_data_stable, src_valid_i && !src_ready_o |=> $stable(src_data_i), src_clk_i,
              src_rst_ni)
  // No overflow: the level seen here never exceeds Depth, and a push never happens when full.
  `ACG_ASSERT(no_overflow, push |-> !full, src_clk_i, src_rst_ni)
  `ACG_ASSERT(fill_in_range, link |-> 32'(fill_level) <= Depth, src_clk_i, src_rst_ni)
  `ACG_ASSERT(full_at_depth, link |-> full == (32'(fill_level) == Depth), src_clk_i, src_rst_ni)
  // The crossing pointer is the gray code of the binary one and moves by one bit at a time,
  // except at the clear.
  `ACG_ASSERT(wptr_gray_matches, wptr_gray_q == (wptr_bin_q ^ (wptr_bin_q >> 1)), src_clk_i,
              src_rst_ni)
  `ACG_ASSERT(wptr_gray_one_bit, !$past(clear) |-> $onehot0(wptr_gray_q ^ $past(wptr_gray_q)),
              src_clk_i, src_rst_ni)
  // The synchronized read pointer never passes the write pointer.
  `ACG_ASSERT(rptr_behind_wptr, link && linked_q |-> $past(fill_level) + ptr_t'($past(push)
                                ) >= fill_level, src_clk_i, src_rst_ni)
  // A push happens only while linked.
  `ACG_ASSERT(push_only_linked, push |-> link, src_clk_i, src_rst_ni)
  `ACG_COVER(cover_full, full && src_valid_i, src_clk_i, src_rst_ni)
`endif

endmodule
