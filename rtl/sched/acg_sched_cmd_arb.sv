// Command arbiter of one lane: the register file's host commands and the acquisition unit's
// handover commands into the scheduler's single command port, and the answers back.
//
// Function: two requesters, the host (register file) and the handover (acquisition), both
// host_cmd_t valid/ready. While no command is in flight the scheduler's port is offered the
// host command when one is waiting, else the handover command; a choice offered and not yet
// taken is held until the transfer, so the offer stays stable. A transferred command is in
// flight until the scheduler's done or refused pulse: no other command is offered meanwhile
// (one command in flight per lane), and done, refused and the READ readback go only to the
// requester whose command it was. A host command waiting in the same cycle as a handover
// command therefore goes first; a handover waits at most for the host command in flight.
// Latency: the offer is combinational from the requesters, a transfer is the requester's
// transfer in the same cycle; answers are routed combinationally in their cycle; the next
// command can be offered in the cycle after an answer.
// Handshakes: host_cmd, ho_cmd and cmd are valid/ready (valid held, payload stable until
// ready); done, refused and readback are one-cycle pulses, exactly one done or refused per
// transferred command, readback only with the done of a host READ.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_cmd_arb #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type host_cmd_t = logic,  // channel command with staging
  parameter type readback_t = logic,  // READ result
  parameter int unsigned LaneIdx = 0  // lane served
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Host commands (register file)
  input logic host_cmd_valid_i,  // command offered
  output logic host_cmd_ready_o,  // command taken
  input host_cmd_t host_cmd_i,  // command and staging
  output logic host_cmd_done_o,  // pulse: completed
  output logic host_cmd_refused_o,  // pulse: refused
  output logic host_readback_valid_o,  // pulse: READ result
  output readback_t host_readback_o,  // READ result
  // Handover commands (acquisition)
  input logic ho_cmd_valid_i,  // command offered
  output logic ho_cmd_ready_o,  // command taken
  input host_cmd_t ho_cmd_i,  // ChanCmdHandover with its values
  output logic ho_cmd_done_o,  // pulse: completed
  output logic ho_cmd_refused_o,  // pulse: refused
  // Scheduler command port
  output logic cmd_valid_o,  // command offered
  input logic cmd_ready_i,  // scheduler takes it
  output host_cmd_t cmd_o,  // the command
  input logic cmd_done_i,  // pulse: completed
  input logic cmd_refused_i,  // pulse: refused
  input logic readback_valid_i,  // pulse: READ result
  input readback_t readback_i  // READ result
);

  import acg_pkg::*;

  // Requesters.
  typedef enum logic [0:0] {
    ReqHost = 1'b0,  // register file
    ReqHo   = 1'b1   // acquisition handover
  } req_e;

  req_e sel;  // requester offered in this cycle
  req_e sel_q;  // requester of an offer still waiting for ready
  logic offer_d;  // an offer waits for ready
  logic offer_q;
  logic xfer;  // a command transfers to the scheduler
  logic answer;  // the scheduler answers the command in flight
  logic busy_d;  // a command is in flight
  logic busy_q;
  req_e owner_d;  // requester of the command in flight
  req_e owner_q;

  // ---------------------------------------------------------------------------------------------
  // Selection and offer: the host first, a waiting offer held
  // ---------------------------------------------------------------------------------------------
  always_comb begin : select
    if (offer_q) begin
      sel = sel_q;
    end else if (host_cmd_valid_i) begin
      sel = ReqHost;
    end else begin
      sel = ReqHo;
    end
  end

  always_comb begin : offer
    cmd_valid_o      = !busy_q && ((sel == ReqHost) ? host_cmd_valid_i : ho_cmd_valid_i);
    cmd_o            = (sel == ReqHost) ? host_cmd_i : ho_cmd_i;
    host_cmd_ready_o = !busy_q && (sel == ReqHost) && cmd_ready_i;
    ho_cmd_ready_o   = !busy_q && (sel == ReqHo) && cmd_ready_i;
    xfer             = cmd_valid_o && cmd_ready_i;
    offer_d          = cmd_valid_o && !cmd_ready_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Command in flight and its owner
  // ---------------------------------------------------------------------------------------------
  always_comb begin : in_flight
    answer  = cmd_done_i || cmd_refused_i;
    busy_d  = busy_q;
    owner_d = owner_q;
    if (xfer) begin
      busy_d  = 1'b1;
      owner_d = sel;
    end else if (answer) begin
      busy_d = 1'b0;
    end
  end

  `ACG_FF(offer_q, offer_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(sel_q, sel, offer_d, ReqHost, clk_i, rst_ni)
  `ACG_FF(busy_q, busy_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(owner_q, owner_d, ReqHost, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Answers to the owner
  // ---------------------------------------------------------------------------------------------
  always_comb begin : route
    host_cmd_done_o       = cmd_done_i && (owner_q == ReqHost);
    host_cmd_refused_o    = cmd_refused_i && (owner_q == ReqHost);
    host_readback_valid_o = readback_valid_i && (owner_q == ReqHost);
    host_readback_o       = readback_i;
    ho_cmd_done_o         = cmd_done_i && (owner_q == ReqHo);
    ho_cmd_refused_o      = cmd_refused_i && (owner_q == ReqHo);
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane, LaneIdx < Cfg.num_lanes)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({host_cmd_valid_i, ho_cmd_valid_i, cmd_ready_i, cmd_done_i,
                                         cmd_refused_i, readback_valid_i}), clk_i, rst_ni)
  // Requesters: valid held and payload stable until ready; each sends its own operations.
  `ACG_ASSUME(host_valid_held, host_cmd_valid_i && !host_cmd_ready_o |=> host_cmd_valid_i, clk_i,
              rst_ni)
  `ACG_ASSUME(host_data_stable, host_cmd_valid_i && !host_cmd_ready_o |=> $stable(host_cmd_i),
              clk_i, rst_ni)
  `ACG_ASSUME(ho_valid_held, ho_cmd_valid_i && !ho_cmd_ready_o |=> ho_cmd_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(ho_data_stable, ho_cmd_valid_i && !ho_cmd_ready_o |=> $stable(ho_cmd_i), clk_i,
              rst_ni)
  `ACG_ASSUME(host_op_not_handover, host_cmd_valid_i |-> host_cmd_i.op != ChanCmdHandover, clk_i,
              rst_ni)
  `ACG_ASSUME(ho_op_handover, ho_cmd_valid_i |-> ho_cmd_i.op == ChanCmdHandover, clk_i, rst_ni)
  if (Cfg.num_lanes > 1) begin : gen_check_lane
    `ACG_ASSUME(ho_cmd_lane,
                ho_cmd_valid_i |-> (32'(ho_cmd_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx, clk_i,
                rst_ni)
  end
  // Scheduler: one answer per command in flight, a readback only with a host READ's done.
  `ACG_ASSUME(answer_in_flight, answer |-> busy_q, clk_i, rst_ni)
  `ACG_ASSUME(answer_single, !(cmd_done_i && cmd_refused_i), clk_i, rst_ni)
  `ACG_ASSUME(readback_host_done, readback_valid_i |-> cmd_done_i && (owner_q == ReqHost), clk_i,
              rst_ni)
  // The offer: valid held and payload stable until ready, nothing offered while in flight.
  `ACG_ASSERT(cmd_valid_held, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(cmd_data_stable, cmd_valid_o && !cmd_ready_i |=> $stable(cmd_o), clk_i, rst_ni)
  `ACG_ASSERT(one_in_flight, busy_q |-> !cmd_valid_o && !host_cmd_ready_o && !ho_cmd_ready_o,
              clk_i, rst_ni)
  `ACG_ASSERT(no_transfer_with_answer, !(xfer && answer), clk_i, rst_ni)
  // A host command waiting with no offer held and nothing in flight is the one offered.
  `ACG_ASSERT(host_first,
              !busy_q && !offer_q && host_cmd_valid_i |-> cmd_valid_o && (sel == ReqHost), clk_i,
              rst_ni)
  // Transfers: at most one requester, and the scheduler's transfer is exactly that one.
  `ACG_ASSERT(ready_onehot, !(host_cmd_ready_o && ho_cmd_ready_o), clk_i, rst_ni)
  `ACG_ASSERT(
    transfer_matches,
    xfer == ((host_cmd_valid_i && host_cmd_ready_o) || (ho_cmd_valid_i && ho_cmd_ready_o)), clk_i,
    rst_ni)
  // Answers: to the owner only, one per command.
  `ACG_ASSERT(answer_onehot, $onehot0({host_cmd_done_o, host_cmd_refused_o, ho_cmd_done_o,
                                       ho_cmd_refused_o}), clk_i, rst_ni)
  `ACG_ASSERT(
    answer_routed,
    answer |-> (host_cmd_done_o || host_cmd_refused_o) != (ho_cmd_done_o || ho_cmd_refused_o),
    clk_i, rst_ni)
  `ACG_ASSERT(readback_with_done, host_readback_valid_o |-> host_cmd_done_o, clk_i, rst_ni)
  `ACG_ASSERT(offer_idle, offer_q |-> !busy_q, clk_i, rst_ni)
  `ACG_COVER(cover_both_waiting, host_cmd_valid_i && ho_cmd_valid_i && !busy_q, clk_i, rst_ni)
  `ACG_COVER(cover_ho_after_host, ho_cmd_valid_i && host_cmd_done_o, clk_i, rst_ni)
  `ACG_COVER(cover_ho_refused, ho_cmd_refused_o, clk_i, rst_ni)
`endif

endmodule
