// AXI4-Lite subordinate of the register window: one access at a time, carried to the core clock.
//
// Function: the bus side takes one write (AW and W together) or one read (AR), alternating
// between them when both wait, and sends it as reg_req_t through acg_cdc_bundle; the core side
// offers it to the register file as a one-cycle pulse and returns the reg_rsp_t through a
// second acg_cdc_bundle. rsp.error becomes SLVERR, otherwise OKAY.
// Resets: every flop is reset by its own side's reset only; the other side's reset reaches it as
// data, the clear of the crossings' handshakes (flops of its own clock). A core reset seen while
// an access waits completes it with SLVERR; an access offered while the core is held in reset
// waits for the core. A bus reset makes the core side drop the access it has not yet offered and
// the answer of the one it has, so an answer never reaches a later access. test_mode_i (scan)
// bypasses the handshakes: each side then sees its own reset only.
// Latency: an access is answered about 2 * (Stages + 1) cycles of each clock plus the register
// file's latency after its address handshake. AWREADY, WREADY and ARREADY are low while an access
// is in flight. Handshakes: AXI4-Lite on the bus side; reg_req_valid_o and reg_rsp_valid_i are
// one-cycle pulses, one access outstanding.
// Asynchronous nets: inside the two acg_cdc_bundle instances (constraints in their header); no
// other signal crosses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_axil_sub #(
  parameter type         axil_req_t = logic,  // AXI4-Lite request (manager -> subordinate)
  parameter type         axil_rsp_t = logic,  // AXI4-Lite response
  parameter type         reg_req_t  = logic,  // register access, core clock
  parameter type         reg_rsp_t  = logic,  // register answer, core clock
  parameter int unsigned Stages     = 2       // synchronizer stages of every crossing
) (
  // Bus clock domain
  input  logic      clk_bus_i,          // bus clock
  input  logic      rst_bus_ni,         // bus reset, asynchronous, active low
  input  axil_req_t axil_req_i,         // AXI4-Lite request channels
  output axil_rsp_t axil_rsp_o,         // AXI4-Lite response channels
  // Core clock domain
  input  logic      clk_core_i,         // core clock
  input  logic      rst_core_ni,        // core reset, asynchronous, active low
  output logic      reg_req_valid_o,    // pulse: register access
  output reg_req_t  reg_req_o,          // register access
  input  logic      reg_rsp_valid_i,    // pulse: answer to the access
  input  reg_rsp_t  reg_rsp_i,          // answer
  // Test
  input  logic      test_mode_i = 1'b0  // scan: reset synchronizers and crossings bypassed
);

  // Bus-side access states.
  typedef enum logic [2:0] {
    BusIdle    = 3'd0,  // waiting for AW and W, or AR
    BusSend    = 3'd1,  // access offered to the request crossing
    BusWait    = 3'd2,  // access in the core domain, waiting for the answer
    BusWriteRsp = 3'd3,  // B offered
    BusReadRsp  = 3'd4   // R offered
  } bus_state_e;

  // ---- Bus side ----------------------------------------------------------------------------
  bus_state_e        bus_state_d;
  bus_state_e        bus_state_q;
  logic              bus_take_write;
  logic              bus_take_read;
  logic              bus_prefer_read_d;  // a write was served last: a waiting read goes first
  logic              bus_prefer_read_q;
  reg_req_t          bus_req_d;
  reg_req_t          bus_req_q;
  logic              bus_req_load;
  logic              bus_req_ready;
  logic              bus_rsp_valid;
  reg_rsp_t          bus_rsp;
  logic              bus_core_clear;  // core reset seen by the request crossing (bus flop)
  logic              bus_lost_d;  // a core reset seen since the access was sent: answer lost
  logic              bus_lost_q;
  logic       [31:0] bus_rdata_d;
  logic       [31:0] bus_rdata_q;
  logic       [ 1:0] bus_resp_d;
  logic       [ 1:0] bus_resp_q;
  logic              bus_rsp_load;
  logic              unused_bus_rsp_clear;  // a core reset is seen through the request crossing

  // ---- Core side ---------------------------------------------------------------------------
  logic              core_req_valid;  // pulse from the request crossing
  reg_req_t          core_req;
  logic              core_pend_d;  // an access waits to be offered to the register file
  logic              core_pend_q;
  logic              core_busy_d;  // the register file has an access and owes its answer
  logic              core_busy_q;
  logic              core_orphan_d;  // the answer owed belongs to an access before a reset
  logic              core_orphan_q;
  logic              core_offer;
  logic              core_rsp_hold_d;  // answer waiting for the response crossing
  logic              core_rsp_hold_q;
  reg_rsp_t          core_rsp_q;
  logic              core_rsp_ready;
  logic              core_bus_clear;  // bus reset seen by the request crossing (core flop)
  logic              core_rsp_clear;  // bus reset seen by the response crossing (core flop)
  logic              core_rsp_keep;

  // ---------------------------------------------------------------------------------------------
  // Bus side: AXI4-Lite handshakes
  // ---------------------------------------------------------------------------------------------
  always_comb begin : bus_accept
    bus_take_write = 1'b0;
    bus_take_read  = 1'b0;
    if (bus_state_q == BusIdle) begin
      if (axil_req_i.ar_valid && (bus_prefer_read_q || !(axil_req_i.aw_valid
                                                         && axil_req_i.w_valid))) begin
        bus_take_read = 1'b1;
      end else if (axil_req_i.aw_valid && axil_req_i.w_valid) begin
        bus_take_write = 1'b1;
      end
    end
    bus_req_load      = bus_take_write || bus_take_read;
    bus_prefer_read_d = bus_take_write ? 1'b1 : (bus_take_read ? 1'b0 : bus_prefer_read_q);
    bus_req_d         = bus_req_q;
    bus_req_d.write   = bus_take_write;
    bus_req_d.addr    = bus_take_write ? axil_req_i.aw.addr : axil_req_i.ar.addr;
    bus_req_d.wdata   = bus_take_write ? axil_req_i.w.data : '0;
    bus_req_d.wstrb   = bus_take_write ? axil_req_i.w.strb : '0;
  end

  always_comb begin : bus_fsm
    bus_state_d  = bus_state_q;
    bus_lost_d   = bus_lost_q;
    bus_rsp_load = 1'b0;
    bus_rdata_d  = bus_rdata_q;
    bus_resp_d   = bus_resp_q;
    case (bus_state_q)
      BusIdle: begin
        if (bus_req_load) begin
          bus_state_d = BusSend;
        end
      end
      BusSend: begin
        // The crossing takes the access only while linked, never while it clears: a core reset
        // seen from here on is one the access may not have survived.
        if (bus_req_ready) begin
          bus_lost_d  = 1'b0;
          bus_state_d = BusWait;
        end
      end
      BusWait: begin
        // An access that met a core reset is answered SLVERR unless its answer came first. An
        // answer the core sent just before its reset reaches this side, if at all, before the
        // response crossing sees that reset, within a cycle of bus_lost_q rising, so a late one
        // arrives while bus_lost_q is still set and no later access waits yet (the next one is
        // taken only when the request crossing has linked again).
        if (bus_rsp_valid || bus_lost_q) begin
          bus_rsp_load = 1'b1;
          bus_rdata_d = (bus_rsp_valid && !bus_lost_q && !bus_rsp.error) ? bus_rsp.rdata : '0;
          bus_resp_d   = (bus_rsp_valid && !bus_lost_q && !bus_rsp.error) ? acg_pkg::AxiRespOkay
                                                                           : acg_pkg::AxiRespSlvErr;
          bus_state_d = bus_req_q.write ? BusWriteRsp : BusReadRsp;
        end
      end
      BusWriteRsp: begin
        if (axil_req_i.b_ready) begin
          bus_state_d = BusIdle;
        end
      end
      BusReadRsp: begin
        if (axil_req_i.r_ready) begin
          bus_state_d = BusIdle;
        end
      end
      default: begin
        bus_state_d = BusIdle;
      end
    endcase
    // The request crossing's clear: the core side has been reset. It is never high in the cycle
    // the crossing takes an access (it holds the crossing unlinked).
    if (bus_core_clear) begin
      bus_lost_d = 1'b1;
    end
  end

  `ACG_FF(bus_state_q, bus_state_d, BusIdle, clk_bus_i, rst_bus_ni)
  `ACG_FF(bus_prefer_read_q, bus_prefer_read_d, 1'b0, clk_bus_i, rst_bus_ni)
  `ACG_FF(bus_lost_q, bus_lost_d, 1'b1, clk_bus_i, rst_bus_ni)
  `ACG_FFLNR(bus_req_q, bus_req_d, bus_req_load, clk_bus_i)
  `ACG_FFLNR(bus_rdata_q, bus_rdata_d, bus_rsp_load, clk_bus_i)
  `ACG_FFLNR(bus_resp_q, bus_resp_d, bus_rsp_load, clk_bus_i)

  always_comb begin : bus_outputs
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = bus_take_write;
    axil_rsp_o.w_ready  = bus_take_write;
    axil_rsp_o.ar_ready = bus_take_read;
    axil_rsp_o.b_valid  = (bus_state_q == BusWriteRsp);
    axil_rsp_o.b.resp   = bus_resp_q;
    axil_rsp_o.r_valid  = (bus_state_q == BusReadRsp);
    axil_rsp_o.r.data   = bus_rdata_q;
    axil_rsp_o.r.resp   = bus_resp_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  acg_cdc_bundle #(
    .data_t(reg_req_t),
    .Stages(Stages)
  ) u_req_cdc (
    .src_clk_i  (clk_bus_i),
    .src_rst_ni (rst_bus_ni),
    .src_valid_i(bus_state_q == BusSend),
    .src_ready_o(bus_req_ready),
    .src_data_i (bus_req_q),
    .src_clear_o(bus_core_clear),
    .dst_clk_i  (clk_core_i),
    .dst_rst_ni (rst_core_ni),
    .dst_valid_o(core_req_valid),
    .dst_data_o (core_req),
    .dst_clear_o(core_bus_clear),
    .test_mode_i(test_mode_i)
  );

  acg_cdc_bundle #(
    .data_t(reg_rsp_t),
    .Stages(Stages)
  ) u_rsp_cdc (
    .src_clk_i  (clk_core_i),
    .src_rst_ni (rst_core_ni),
    .src_valid_i(core_rsp_hold_q),
    .src_ready_o(core_rsp_ready),
    .src_data_i (core_rsp_q),
    .src_clear_o(core_rsp_clear),
    .dst_clk_i  (clk_bus_i),
    .dst_rst_ni (rst_bus_ni),
    .dst_valid_o(bus_rsp_valid),
    .dst_data_o (bus_rsp),
    .dst_clear_o(unused_bus_rsp_clear),
    .test_mode_i(test_mode_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Core side: offer the access to the register file, hold its answer for the crossing
  // ---------------------------------------------------------------------------------------------
  // A bus reset reaches this side as the crossings' clears. The request crossing delivers a word
  // sent before the bus reset only until its clear rises, and a new access only after it has
  // linked again, so the pending access, the offer, the orphan mark and the answer kept all
  // follow its clear. The answer held for the response crossing is withdrawn while that
  // crossing clears (it takes nothing then): an answer kept before the request crossing's clear
  // rose is either already in the response crossing, which drops it, or still held when the
  // response crossing's clear, within a cycle of the other, is seen.
  // The register file answers every access it was given, even one whose bus side has gone
  // through a reset since; that answer is dropped (core_orphan_q), and a newer access waits for
  // it so that the register file never holds two accesses.
  always_comb begin : core_control
    core_offer      = core_pend_q && !core_busy_q && !core_bus_clear;
    core_rsp_keep   = reg_rsp_valid_i && !core_orphan_q && !core_bus_clear;
    core_pend_d     = core_pend_q;
    core_busy_d     = core_busy_q;
    core_rsp_hold_d = core_rsp_hold_q;
    if (core_bus_clear) begin
      core_pend_d = 1'b0;
    end else if (core_req_valid) begin
      core_pend_d = 1'b1;
    end else if (core_offer) begin
      core_pend_d = 1'b0;
    end
    if (core_offer) begin
      core_busy_d = 1'b1;
    end else if (reg_rsp_valid_i) begin
      core_busy_d = 1'b0;
    end
    // Set by a bus reset, kept only while the access of before the reset is owed.
    core_orphan_d = (core_orphan_q || core_bus_clear) && core_busy_q && !reg_rsp_valid_i;
    if (core_rsp_clear) begin
      core_rsp_hold_d = 1'b0;
    end else if (core_rsp_keep) begin
      core_rsp_hold_d = 1'b1;
    end else if (core_rsp_hold_q && core_rsp_ready) begin
      core_rsp_hold_d = 1'b0;
    end
  end

  `ACG_FF(core_pend_q, core_pend_d, 1'b0, clk_core_i, rst_core_ni)
  `ACG_FF(core_busy_q, core_busy_d, 1'b0, clk_core_i, rst_core_ni)
  `ACG_FF(core_orphan_q, core_orphan_d, 1'b0, clk_core_i, rst_core_ni)
  `ACG_FF(core_rsp_hold_q, core_rsp_hold_d, 1'b0, clk_core_i, rst_core_ni)
  `ACG_FFLNR(core_rsp_q, reg_rsp_i, core_rsp_keep, clk_core_i)

  `ACG_FF(reg_req_valid_o, core_offer, 1'b0, clk_core_i, rst_core_ni)
  `ACG_FFLNR(reg_req_o, core_req, core_offer, clk_core_i)

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_stages, Stages >= 2)
  `ACG_ASSERT_INIT(check_req_width, $bits(reg_req_t) == acg_pkg::RegAddrWidth + 1 + 32 + 4)
  `ACG_ASSERT_INIT(check_rsp_width, $bits(reg_rsp_t) == 32 + 1)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(bus_valids_known, !$isunknown({axil_req_i.aw_valid, axil_req_i.w_valid,
                                             axil_req_i.ar_valid, axil_req_i.b_ready,
                                             axil_req_i.r_ready}), clk_bus_i, rst_bus_ni)
  // One access at a time: no address is accepted while an access is in flight.
  logic bus_any_ready;

  assign bus_any_ready = axil_rsp_o.aw_ready || axil_rsp_o.w_ready || axil_rsp_o.ar_ready;

  `ACG_ASSERT(one_access, (bus_state_q != BusIdle) |-> !bus_any_ready, clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(take_one_kind, !(bus_take_write && bus_take_read), clk_bus_i, rst_bus_ni)
  // AW and W are taken together.
  `ACG_ASSERT(aw_with_w, axil_rsp_o.aw_ready == axil_rsp_o.w_ready, clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(b_valid_held, axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid,
              clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(b_stable, axil_rsp_o.b_valid && !axil_req_i.b_ready |=> $stable(axil_rsp_o.b),
              clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(r_valid_held, axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid,
              clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(r_stable, axil_rsp_o.r_valid && !axil_req_i.r_ready |=> $stable(axil_rsp_o.r),
              clk_bus_i, rst_bus_ni)
  // The manager holds each request channel until it is taken (AXI4-Lite rule).
  `ACG_ASSUME(aw_held, axil_req_i.aw_valid && !axil_rsp_o.aw_ready |=> axil_req_i.aw_valid,
              clk_bus_i, rst_bus_ni)
  `ACG_ASSUME(aw_stable, axil_req_i.aw_valid && !axil_rsp_o.aw_ready |=> $stable(axil_req_i.aw),
              clk_bus_i, rst_bus_ni)
  `ACG_ASSUME(w_held, axil_req_i.w_valid && !axil_rsp_o.w_ready |=> axil_req_i.w_valid, clk_bus_i,
              rst_bus_ni)
  `ACG_ASSUME(w_stable, axil_req_i.w_valid && !axil_rsp_o.w_ready |=> $stable(axil_req_i.w),
              clk_bus_i, rst_bus_ni)
  `ACG_ASSUME(ar_held, axil_req_i.ar_valid && !axil_rsp_o.ar_ready |=> axil_req_i.ar_valid,
              clk_bus_i, rst_bus_ni)
  `ACG_ASSUME(ar_stable, axil_req_i.ar_valid && !axil_rsp_o.ar_ready |=> $stable(axil_req_i.ar),
              clk_bus_i, rst_bus_ni)
  // A ready answers a valid, and the outputs are known.
  `ACG_ASSERT(aw_ready_with_valid, axil_rsp_o.aw_ready |-> axil_req_i.aw_valid, clk_bus_i,
              rst_bus_ni)
  `ACG_ASSERT(ar_ready_with_valid, axil_rsp_o.ar_ready |-> axil_req_i.ar_valid, clk_bus_i,
              rst_bus_ni)
  `ACG_ASSERT(bus_outputs_known, !$isunknown({axil_rsp_o.aw_ready, axil_rsp_o.w_ready,
                                              axil_rsp_o.ar_ready, axil_rsp_o.b_valid,
                                              axil_rsp_o.r_valid}), clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(bus_state_legal,
              bus_state_q inside {BusIdle, BusSend, BusWait, BusWriteRsp, BusReadRsp}, clk_bus_i,
              rst_bus_ni)
  // The access is offered to the request crossing until it is taken, then waits for one answer.
  `ACG_ASSERT(send_until_taken,
              (bus_state_q == BusSend) && !bus_req_ready |=> (bus_state_q == BusSend), clk_bus_i,
              rst_bus_ni)
  `ACG_ASSERT(send_payload_stable, (bus_state_q == BusSend) |=> $stable(bus_req_q), clk_bus_i,
              rst_bus_ni)
  `ACG_ASSERT(resp_matches_kind, axil_rsp_o.b_valid |-> bus_req_q.write, clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(rdata_matches_kind, axil_rsp_o.r_valid |-> !bus_req_q.write, clk_bus_i, rst_bus_ni)
  // An answer arrives only for the access in flight, or after a core reset (dropped).
  `ACG_ASSERT(rsp_solicited, bus_rsp_valid |-> (bus_state_q == BusWait) || bus_lost_q, clk_bus_i,
              rst_bus_ni)
  // The register file holds one access: an answer only while it owes one, a new access only
  // after the answer.
  `ACG_ASSUME(reg_rsp_solicited, reg_rsp_valid_i |-> core_busy_q, clk_core_i, rst_core_ni)
  `ACG_ASSUME(reg_rsp_not_with_req, reg_rsp_valid_i |-> !reg_req_valid_o, clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_req_owed, reg_req_valid_o |-> core_busy_q, clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_req_pulse, reg_req_valid_o |=> !reg_req_valid_o, clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_req_known, !$isunknown(reg_req_valid_o), clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_rsp_valid_known, !$isunknown(reg_rsp_valid_i), clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_rsp_known, reg_rsp_valid_i |-> !$isunknown(reg_rsp_i), clk_core_i, rst_core_ni)
  `ACG_ASSERT(reg_req_payload_known, reg_req_valid_o |-> !$isunknown(reg_req_o), clk_core_i,
              rst_core_ni)
  // Every access delivered by the crossing is offered once: an offer needs a pending access.
  `ACG_ASSERT(offer_pending, core_offer |-> core_pend_q, clk_core_i, rst_core_ni)
  // The answer waits for the response crossing and is handed over once, or withdrawn while that
  // crossing clears after a bus reset.
  `ACG_ASSERT(rsp_hold_until_taken,
              core_rsp_hold_q && !core_rsp_ready && !core_rsp_clear |=> core_rsp_hold_q,
              clk_core_i, rst_core_ni)
  `ACG_ASSERT(rsp_hold_stable, core_rsp_hold_q && !core_rsp_ready |=> $stable(core_rsp_q),
              clk_core_i, rst_core_ni)
  `ACG_ASSERT(core_one_pending, core_req_valid |-> !core_pend_q, clk_core_i, rst_core_ni)
  `ACG_ASSERT(core_rsp_no_overwrite, core_rsp_keep |-> !core_rsp_hold_q, clk_core_i, rst_core_ni)
  // A bus reset seen: nothing is offered, kept or left pending while the request crossing clears.
  `ACG_ASSERT(no_offer_in_clear, core_bus_clear |-> !core_offer && !core_rsp_keep, clk_core_i,
              rst_core_ni)
  `ACG_ASSERT(clear_drops_pending, core_bus_clear |=> !core_pend_q, clk_core_i, rst_core_ni)
  // A core reset seen: the bus side takes no access while the request crossing clears, and an
  // access in flight is then answered without waiting for the core.
  `ACG_ASSERT(no_send_in_clear, bus_core_clear |-> !bus_req_ready, clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(
    lost_answered,
    (bus_state_q == BusWait) && bus_lost_q |=> bus_state_q inside {BusWriteRsp, BusReadRsp},
    clk_bus_i, rst_bus_ni)
`endif

endmodule
