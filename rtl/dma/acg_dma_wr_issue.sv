// Write issue of the results DMA (core clock): picks the next ring burst round-robin, sends its
// command and then its beats into the core-to-bus crossings, and routes the write responses
// coming back to the rings by AXI ID.
//
// A burst is granted when no burst is being sent, the command register is free (or leaves in
// this cycle) and fewer than BurstsMax write bursts are in flight; the ring sees the grant in
// the same cycle. The command register offers the burst to the command crossing from the next
// cycle on; the beats follow one per cycle from that cycle as the ring and the beat crossing
// allow, WLAST on the last, so the beats of every burst are contiguous and in command order. A
// burst in flight is released by its response. Throughput: len + 1 cycles per burst of len
// beats.
// Responses: the crossing delivers one per cycle, never back-pressured; the response of ring r
// (ID r) is a one-cycle pulse on b_valid_o[r]. The read ID never has a write response.
// Handshakes: aw_*, w_* valid/ready into the crossings; ring requests with same-cycle grants.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_dma_wr_issue #(
  parameter int unsigned NumRings = acg_dma_pkg::NumRings,
  parameter int unsigned BurstsMax = 72  // write bursts in flight, all rings
) (
  input  logic                                    clk_i,         // core clock
  input  logic                                    rst_ni,        // core reset
  // Rings
  input  logic                     [NumRings-1:0] req_i,         // ring r has a burst
  input  acg_dma_pkg::ring_burst_t [NumRings-1:0] burst_i,       // its address and length
  output logic                     [NumRings-1:0] gnt_o,         // granted in this cycle
  input  logic                     [NumRings-1:0] beat_valid_i,  // ring r offers a beat
  output logic                     [NumRings-1:0] beat_ready_o,  // the beat is taken
  input  acg_dma_pkg::beat_data_t  [NumRings-1:0] beat_data_i,   // the beats
  output logic                     [NumRings-1:0] b_valid_o,     // response for ring r (pulse)
  output logic                     [         1:0] b_resp_o,      // its code
  // Core-to-bus crossings
  output logic                                    aw_valid_o,    // burst command
  input  logic                                    aw_ready_i,
  output acg_dma_pkg::aw_cmd_t                    aw_o,
  output logic                                    w_valid_o,     // write beat
  input  logic                                    w_ready_i,
  output acg_dma_pkg::w_beat_t                    w_o,
  // Bus-to-core crossing
  input  logic                                    b_valid_i,     // write response
  input  acg_dma_pkg::b_rsp_t                     b_i,
  // Status
  output logic                                    idle_o         // no burst being sent or in flight
);

  import acg_pkg::*;
  import acg_dma_pkg::*;

  localparam int unsigned SelWidth = $clog2(NumRings);
  localparam int unsigned FlightWidth = $clog2(BurstsMax + 1);

  typedef logic [NumRings-1:0] vec_t;
  typedef logic [SelWidth-1:0] sel_t;

  vec_t                        prio_mask_d;
  vec_t                        prio_mask_q;
  vec_t                        gnt_masked;
  vec_t                        gnt_any;
  sel_t                        idx_masked;
  sel_t                        idx_any;
  logic                        valid_masked;
  logic                        valid_any;
  sel_t                        gnt_idx;
  logic                        grant;
  vec_t                        req_masked;
  logic                        aw_valid_d;
  logic                        aw_valid_q;
  aw_cmd_t                     aw_d;
  aw_cmd_t                     aw_q;
  logic                        busy_d;
  logic                        busy_q;
  sel_t                        sel_d;
  sel_t                        sel_q;
  logic    [BurstCntWidth-1:0] left_d;
  logic    [BurstCntWidth-1:0] left_q;
  logic                        w_hs;
  logic    [  FlightWidth-1:0] flight_d;
  logic    [  FlightWidth-1:0] flight_q;
  logic                        b_ring;

  // ---------------------------------------------------------------------------------------------
  // Round-robin choice among the ring requests: the rings above the last winner first
  // ---------------------------------------------------------------------------------------------
  acg_arb_fixed #(
    .N(NumRings)
  ) u_arb_masked (
    .req_i    (req_masked),
    .gnt_o    (gnt_masked),
    .gnt_idx_o(idx_masked),
    .valid_o  (valid_masked)
  );

  acg_arb_fixed #(
    .N(NumRings)
  ) u_arb_any (
    .req_i    (req_i),
    .gnt_o    (gnt_any),
    .gnt_idx_o(idx_any),
    .valid_o  (valid_any)
  );

  assign req_masked = req_i & prio_mask_q;

  always_comb begin : grant_select
    grant   = valid_any && !busy_q && (!aw_valid_q || aw_ready_i) && (32'(flight_q) < BurstsMax);
    gnt_idx = valid_masked ? idx_masked : idx_any;
    gnt_o   = '0;
    if (grant) begin
      gnt_o = valid_masked ? gnt_masked : gnt_any;
    end
    for (int unsigned r = 0; r < NumRings; r++) begin
      prio_mask_d[r] = (r > 32'(gnt_idx));
    end
  end

  `ACG_FFL(prio_mask_q, prio_mask_d, grant, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Burst command, then its beats
  // ---------------------------------------------------------------------------------------------
  // Outputs towards the crossings and the rings, each from flops and the other side's ready or
  // valid only: a valid never depends on a ready, a ready never on a valid.
  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = busy_q && beat_valid_i[sel_q];
  assign w_hs = w_valid_o && w_ready_i;

  always_comb begin : beat_select
    w_o.data            = beat_data_i[sel_q];
    w_o.last            = (left_q == BurstCntWidth'(1));
    beat_ready_o        = '0;
    beat_ready_o[sel_q] = busy_q && w_ready_i;
  end

  always_comb begin : burst_send
    aw_d.id    = AxiIdWidth'(gnt_idx);
    aw_d.addr  = burst_i[gnt_idx].addr;
    aw_d.len   = burst_i[gnt_idx].len;
    aw_valid_d = aw_valid_q && !aw_ready_i;
    if (grant) begin
      aw_valid_d = 1'b1;
    end

    busy_d = busy_q;
    sel_d  = sel_q;
    left_d = left_q;
    if (w_hs) begin
      left_d = left_q - 1'b1;
      busy_d = !w_o.last;
    end
    if (grant) begin
      busy_d = 1'b1;
      sel_d  = gnt_idx;
      left_d = BurstCntWidth'(burst_i[gnt_idx].len) + 1'b1;
    end
  end

  `ACG_FF(aw_valid_q, aw_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(aw_q, aw_d, grant, clk_i)
  `ACG_FF(busy_q, busy_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(sel_q, sel_d, '0, clk_i, rst_ni)
  `ACG_FF(left_q, left_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Responses and bursts in flight
  // ---------------------------------------------------------------------------------------------
  always_comb begin : responses
    b_ring    = b_valid_i && (32'(b_i.id) < NumRings);
    b_resp_o  = b_i.resp;
    b_valid_o = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      b_valid_o[r] = b_ring && (32'(b_i.id) == r);
    end
    flight_d = flight_q + FlightWidth'(grant) - FlightWidth'(b_ring);
    idle_o   = !busy_q && !aw_valid_q && (flight_q == '0);
  end

  `ACG_FF(flight_q, flight_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_rings, (NumRings >= 2) && (NumRings <= 2 ** AxiIdWidth - 1))
  `ACG_ASSERT_INIT(check_bursts, BurstsMax >= 1)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_known, !$isunknown(req_i), clk_i, rst_ni)
  `ACG_ASSERT(b_valid_known, !$isunknown(b_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(gnt_onehot0, $onehot0(gnt_o), clk_i, rst_ni)
  `ACG_ASSERT(gnt_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `ACG_ASSERT(sel_in_range, 32'(sel_q) < NumRings, clk_i, rst_ni)
  `ACG_ASSERT(w_valid_held, w_valid_o && !w_ready_i |=> w_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(w_stable, w_valid_o && !w_ready_i |=> $stable(w_o), clk_i, rst_ni)
  `ACG_ASSERT(left_in_range, busy_q |-> (left_q != '0) && (left_q <= BurstCntWidth'(16)), clk_i,
              rst_ni)
  `ACG_ASSERT(aw_valid_held, aw_valid_o && !aw_ready_i |=> aw_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(aw_stable, aw_valid_o && !aw_ready_i |=> $stable(aw_o), clk_i, rst_ni)
  // Bursts in flight: no overflow, and every write response answers a burst.
  `ACG_ASSERT(flight_no_overflow, grant |-> (32'(flight_q) < BurstsMax), clk_i, rst_ni)
  `ACG_ASSERT(flight_no_underflow, b_ring |-> (flight_q != '0), clk_i, rst_ni)
  `ACG_ASSERT(flight_bounded, 32'(flight_q) <= BurstsMax, clk_i, rst_ni)
  `ACG_ASSERT(no_read_id_response, b_valid_i |-> (32'(b_i.id) < NumRings), clk_i, rst_ni)
  `ACG_COVER(cover_all_rings_request, &req_i, clk_i, rst_ni)
  `ACG_COVER(cover_flight_full, 32'(flight_q) == BurstsMax, clk_i, rst_ni)
`endif

endmodule
