// Clock-domain crossing for a multi-bit word by four-phase request/acknowledge.
//
// The source register captures the word on the src handshake and holds it while the request
// crosses; the destination samples it once the request is synchronized, so no bit of the word
// passes a synchronizer. Latency: dst_valid_o rises Stages + 2 to Stages + 3 dst_clk_i edges
// after the src handshake. Throughput: one word per round trip, about 2 * (Stages + 2) cycles of
// each clock. src_ready_o is high when idle and the crossing is linked. dst_valid_o is a
// one-cycle pulse; dst_data_o holds the last word. The destination never back-pressures.
// Reset: each side's flops are reset by that side's reset only (dst_data_o to '0). A reset of
// the other side reaches this side through the clear handshake (acg_cdc_clear) and clears it
// synchronously: the source drops its request, the destination returns dst_data_o to '0
// without a pulse; src_clear_o / dst_clear_o show that clear (flops of their side). No word is
// created, duplicated or torn, and no output changes between the edges of its own clock.
// test_mode_i (static) bypasses the handshake (both clears low).
// Asynchronous nets (from flops, no logic in front of the crossing):
//   req_async   src -> dst  max delay of one dst_clk_i period
//   ack_async   dst -> src  max delay of one src_clk_i period
//   data_async  src -> dst  max delay of one dst_clk_i period (launched with req_async and
//               sampled at least Stages + 1 dst_clk_i periods later)
//   clr_*_async clear handshake, max delay of one period of the receiving clock
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_cdc_bundle #(
  parameter type data_t = logic,
  parameter int unsigned Stages = 2
) (
  // Source domain
  input  logic  src_clk_i,          // source clock
  input  logic  src_rst_ni,         // source reset, asynchronous, active low
  input  logic  src_valid_i,        // word to send is valid
  output logic  src_ready_o,        // crossing is idle and takes the word
  input  data_t src_data_i,         // word to send
  output logic  src_clear_o,        // destination reset seen: crossing held cleared, no transfer
  // Destination domain
  input  logic  dst_clk_i,          // destination clock
  input  logic  dst_rst_ni,         // destination reset, asynchronous, active low
  output logic  dst_valid_o,        // one-cycle pulse: dst_data_o has a new word
  output data_t dst_data_o,         // last word received
  output logic  dst_clear_o,        // source reset seen: crossing held cleared, no transfer
  // Test
  input  logic  test_mode_i = 1'b0  // scan: clear handshake bypassed (static)
);

  // Source side: clear handshake, request, synchronized acknowledge, word register
  logic  src_clear;
  logic  src_link;
  logic  src_req_d;
  logic  src_req_q;
  logic  src_ack;
  logic  src_accept;
  data_t src_data_q;
  // Destination side: clear handshake, synchronized request, acknowledge, output registers
  logic  dst_clear;
  logic  dst_link;
  logic  dst_req;
  logic  dst_ack_d;
  logic  dst_ack_q;
  logic  dst_capture;
  logic  dst_valid_q;
  data_t dst_data_d;
  data_t dst_data_q;
  // Crossing nets; data_async is stable from before req_async rises until ack_async falls.
  logic  req_async;
  logic  ack_async;
  data_t data_async;
  logic  clr_src_req_async;
  logic  clr_src_ack_async;
  logic  clr_dst_req_async;
  logic  clr_dst_ack_async;

  // ---------------------------------------------------------------------------------------------
  // Source side: four-phase request, raised on the handshake, dropped on the acknowledge
  // ---------------------------------------------------------------------------------------------
  acg_cdc_clear #(
    .Stages(Stages)
  ) i_src_clear (
    .clk_i      (src_clk_i),
    .rst_ni     (src_rst_ni),
    .test_mode_i(test_mode_i),
    .req_async_o(clr_src_req_async),
    .ack_async_o(clr_src_ack_async),
    .req_async_i(clr_dst_req_async),
    .ack_async_i(clr_dst_ack_async),
    .clear_o    (src_clear),
    .link_o     (src_link)
  );

  acg_sync #(
    .Width (1),
    .Stages(Stages + 1)
  ) i_src_ack_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (ack_async),
    .q_o   (src_ack)
  );

  always_comb begin : src_request
    src_ready_o = src_link && !src_req_q && !src_ack;
    src_accept  = src_valid_i && src_ready_o;
    src_req_d   = src_req_q;
    if (src_clear) begin
      src_req_d = 1'b0;
    end else if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_ack) begin
      src_req_d = 1'b0;
    end
  end

  `ACG_FF(src_req_q, src_req_d, 1'b0, src_clk_i, src_rst_ni)
  `ACG_FFLNR(src_data_q, src_data_i, src_accept, src_clk_i)

  assign req_async   = src_req_q;
  assign data_async  = src_data_q;
  assign src_clear_o = src_clear;

  // ---------------------------------------------------------------------------------------------
  // Destination side: capture on the rising request while linked, acknowledge follows it
  // ---------------------------------------------------------------------------------------------
  acg_cdc_clear #(
    .Stages(Stages)
  ) i_dst_clear (
    .clk_i      (dst_clk_i),
    .rst_ni     (dst_rst_ni),
    .test_mode_i(test_mode_i),
    .req_async_o(clr_dst_req_async),
    .ack_async_o(clr_dst_ack_async),
    .req_async_i(clr_src_req_async),
    .ack_async_i(clr_src_ack_async),
    .clear_o    (dst_clear),
    .link_o     (dst_link)
  );

  acg_sync #(
    .Width (1),
    .Stages(Stages + 1)
  ) i_dst_req_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (req_async),
    .q_o   (dst_req)
  );

  // The acknowledge follows the request only while linked, so a word that the source sends
  // before this side has linked is taken at the link, not acknowledged unseen.
  always_comb begin : dst_capture_word
    dst_capture = dst_link && dst_req && !dst_ack_q;
    dst_ack_d   = dst_ack_q;
    dst_data_d  = data_async;
    if (dst_clear) begin
      dst_ack_d  = 1'b0;
      dst_data_d = '0;
    end else if (dst_link) begin
      dst_ack_d = dst_req;
    end
  end

  `ACG_FF(dst_ack_q, dst_ack_d, 1'b0, dst_clk_i, dst_rst_ni)
  `ACG_FF(dst_valid_q, dst_capture, 1'b0, dst_clk_i, dst_rst_ni)
  `ACG_FFL(dst_data_q, dst_data_d, dst_capture || dst_clear, '0, dst_clk_i, dst_rst_ni)

  assign ack_async   = dst_ack_q;
  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;
  assign dst_clear_o = dst_clear;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(src_valid_known, !$isunknown(src_valid_i), src_clk_i, src_rst_ni)
  // Valid/ready on the source input; while the crossing clears (src_clear_o) it takes nothing,
  // and the source may withdraw its word.
  `ACG_ASSUME(src_valid_held, src_valid_i && !src_ready_o && !src_clear |=> src_valid_i, src_clk_i,
              src_rst_ni)
  `ACG_ASSUME(src_data_stable, src_valid_i && !src_ready_o && !src_clear |=> $stable(src_data_i),
              src_clk_i, src_rst_ni)
  // The word on the crossing is stable while the request is up or being acknowledged.
  `ACG_ASSERT(src_data_held, src_req_q || src_ack |=> $stable(src_data_q), src_clk_i, src_rst_ni)
  // Four-phase order: the request drops only after the acknowledge or with a clear, the next
  // word waits for the acknowledge to drop.
  `ACG_ASSERT(src_req_until_ack, src_req_q && !src_ack && !src_clear |=> src_req_q, src_clk_i,
              src_rst_ni)
  // No word is taken while the destination's reset is being cleared.
  `ACG_ASSERT(src_no_ready_in_clear, src_clear_o |-> !src_ready_o, src_clk_i, src_rst_ni)
  `ACG_ASSERT(src_no_accept_in_flight, src_accept |-> !src_req_q && !src_ack, src_clk_i, src_rst_ni)
  `ACG_ASSERT(dst_valid_single, dst_valid_o |=> !dst_valid_o, dst_clk_i, dst_rst_ni)
  `ACG_ASSERT(dst_data_held, !dst_valid_o && !$past(dst_clear) |-> $stable(dst_data_o), dst_clk_i,
              dst_rst_ni)
  `ACG_COVER(cover_src_wait, src_valid_i && !src_ready_o, src_clk_i, src_rst_ni)
`endif

endmodule
