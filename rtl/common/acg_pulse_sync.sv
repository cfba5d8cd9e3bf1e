// Pulse synchronizer: a one-cycle pulse in the source domain becomes a one-cycle pulse in the
// destination domain, by a toggle that crosses and an acknowledge toggle that crosses back.
//
// Latency: dst_pulse_o rises Stages + 1 to Stages + 2 dst_clk_i edges after the src_pulse_i
// cycle. src_busy_o rises the cycle after an accepted pulse and stays high until the
// acknowledge has crossed back (about Stages + 2 cycles of each clock); it is also high while
// the crossing is not linked (a side in reset or the clear handshake of acg_cdc_clear running).
// A pulse while src_busy_o is high is a protocol error: it is dropped and an assertion fires.
// Reset: each side's flops are reset by that side's reset only; a reset of the other side
// reaches this side through the clear handshake and clears the toggles synchronously, so a
// one-sided reset neither creates nor duplicates a pulse (a pulse in flight is lost) and no
// output changes between the edges of its own clock. test_mode_i (static) bypasses the
// handshake for scan. Asynchronous nets (from flops, no logic in front of the crossing):
//   req_toggle_async  src -> dst  max delay of one dst_clk_i period
//   ack_toggle_async  dst -> src  max delay of one src_clk_i period
//   clr_*_async       clear handshake, max delay of one period of the receiving clock
// Handshakes: busy/pulse on the source side, pulse on the destination side.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_pulse_sync #(
  parameter int unsigned Stages = 2
) (
  // Source domain
  input  logic src_clk_i,          // source clock
  input  logic src_rst_ni,         // source reset, asynchronous, active low
  input  logic src_pulse_i,        // one-cycle pulse to send
  output logic src_busy_o,         // a pulse is in flight or the crossing is not linked
  // Destination domain
  input  logic dst_clk_i,          // destination clock
  input  logic dst_rst_ni,         // destination reset, asynchronous, active low
  output logic dst_pulse_o,        // one-cycle pulse received
  // Test
  input  logic test_mode_i = 1'b0  // scan: clear handshake bypassed (static)
);

  // Source side: clear handshake, request toggle, synchronized acknowledge toggle
  logic src_clear;
  logic src_link;
  logic src_toggle_d;
  logic src_toggle_q;
  logic src_ack_toggle;
  logic src_accept;
  // Destination side: clear handshake, synchronized request toggle, last toggle taken
  logic dst_clear;
  logic dst_link;
  logic dst_req_toggle;
  logic dst_toggle_d;
  logic dst_toggle_q;
  // Crossing nets
  logic req_toggle_async;
  logic ack_toggle_async;
  logic clr_src_req_async;
  logic clr_src_ack_async;
  logic clr_dst_req_async;
  logic clr_dst_ack_async;

  // ---------------------------------------------------------------------------------------------
  // Source side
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
    .d_i   (ack_toggle_async),
    .q_o   (src_ack_toggle)
  );

  always_comb begin : src_toggle
    src_busy_o   = !src_link || (src_toggle_q != src_ack_toggle);
    src_accept   = src_pulse_i && !src_busy_o;
    src_toggle_d = src_clear ? 1'b0 : (src_toggle_q ^ src_accept);
  end

  `ACG_FF(src_toggle_q, src_toggle_d, 1'b0, src_clk_i, src_rst_ni)

  assign req_toggle_async = src_toggle_q;

  // ---------------------------------------------------------------------------------------------
  // Destination side: a pulse for each toggle change seen while linked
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
    .d_i   (req_toggle_async),
    .q_o   (dst_req_toggle)
  );

  always_comb begin : dst_toggle
    dst_toggle_d = dst_toggle_q;
    if (dst_clear) begin
      dst_toggle_d = 1'b0;
    end else if (dst_link) begin
      dst_toggle_d = dst_req_toggle;
    end
  end

  `ACG_FF(dst_toggle_q, dst_toggle_d, 1'b0, dst_clk_i, dst_rst_ni)

  assign dst_pulse_o      = dst_link && (dst_req_toggle != dst_toggle_q);
  assign ack_toggle_async = dst_toggle_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(src_pulse_known, !$isunknown(src_pulse_i), src_clk_i, src_rst_ni)
  // Protocol: no pulse while busy, which includes the cycles in which the crossing is not
  // linked.
  `ACG_ASSERT(src_pulse_not_busy, src_pulse_i |-> !src_busy_o, src_clk_i, src_rst_ni)
  `ACG_ASSERT(src_busy_after_pulse, src_accept |=> src_busy_o, src_clk_i, src_rst_ni)
  // Each accepted pulse arrives once: a received pulse lasts one cycle.
  `ACG_ASSERT(dst_pulse_single, dst_pulse_o |=> !dst_pulse_o, dst_clk_i, dst_rst_ni)
  `ACG_COVER(cover_dst_pulse, dst_pulse_o, dst_clk_i, dst_rst_ni)
`endif

endmodule
