// Clear handshake of one side of a clock-domain crossing: tells the other side of this side's
// reset and answers the other side's, so that each side is reset only by its own reset input.
//
// Own reset: req_async_o is set (asynchronously, by this side's reset) and held until the other
// side's acknowledge is seen, so a reset of any length reaches the other side at any clock
// ratio. Other side's reset: clear_o is high while its request is seen (the crossing state of
// this side is cleared synchronously, by this side's flops); ack_async_o answers it.
// link_o: both requests and both acknowledges seen low in this and the previous cycle; the
// side transfers only while link_o is high. clear_o and link_o come from flops of clk_i.
// Latency: clear_o rises Stages to Stages + 1 edges after the other side's reset asserts; link
// returns about four synchronizer delays after the last reset release.
// The payload synchronizers of a crossing cell have Stages + 1 flops: a state change that a
// reset of the other side makes on a crossing net reaches this side no earlier than clear_o.
// test_mode_i = 1 (static, scan): no handshake, clear_o = 0 and link_o = 1; each side is then
// controlled by its own reset input alone.
// Asynchronous nets: req_async_o, ack_async_o from flops, req_async_i and ack_async_i into
// acg_sync: max delay of one period of the receiving clock. Handshakes: four-phase.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_cdc_clear #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,        // clock of this side
  input  logic rst_ni,       // reset of this side, asynchronous, active low
  input  logic test_mode_i,  // 1: handshake bypassed (scan)
  // Crossing nets
  output logic req_async_o,  // this side was reset: the other side clears
  output logic ack_async_o,  // this side has seen the other side's request
  input  logic req_async_i,  // request of the other side
  input  logic ack_async_i,  // acknowledge of this side's request by the other side
  // This side
  output logic clear_o,      // hold the crossing state of this side cleared
  output logic link_o        // both sides out of reset and cleared: transfers allowed
);

  logic req_d;
  logic req_q;  // this side's reset not yet acknowledged
  logic peer_req;  // the other side's request, synchronized
  logic peer_ack;  // the other side's acknowledge, synchronized
  logic quiet;  // no request and no acknowledge seen in this cycle
  logic quiet_q;

  acg_sync #(
    .Width (2),
    .Stages(Stages)
  ) i_peer_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   ({req_async_i, ack_async_i}),
    .q_o   ({peer_req, peer_ack})
  );

  // The request is dropped once the other side has acknowledged it. The acknowledge is the
  // synchronized request itself (a flop of this side).
  always_comb begin : request
    req_d = req_q && !peer_ack;
    quiet = !req_q && !peer_req && !peer_ack;
  end

  `ACG_FF(req_q, req_d, 1'b1, clk_i, rst_ni)
  `ACG_FF(quiet_q, quiet, 1'b0, clk_i, rst_ni)

  assign req_async_o = req_q;
  assign ack_async_o = peer_req;
  assign clear_o     = peer_req && !test_mode_i;
  assign link_o      = (quiet && quiet_q) || test_mode_i;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(test_mode_known, !$isunknown(test_mode_i), clk_i, rst_ni)
  // Four-phase order on this side: the request, once dropped, rises only with a reset.
  `ACG_ASSERT(req_only_from_reset, !req_q |=> !req_q, clk_i, rst_ni)
  // No transfer while the other side is being reset or this side's reset is unanswered.
  `ACG_ASSERT(no_link_in_clear, !test_mode_i && (clear_o || req_q) |-> !link_o, clk_i, rst_ni)
  `ACG_COVER(cover_peer_reset, clear_o, clk_i, rst_ni)
`endif

endmodule
