// Handover refusal while draining, in front of the schedulers' command arbiters.
//
// Function: per lane, a handover command of the acquisition unit offered while refuse_i is high
// is taken here (ready) and answered refused the next cycle, never reaching the arbiter; a
// command already offered to the arbiter before refuse_i rose stays offered until the arbiter
// takes it, and its answers pass through. The schedulers' drain input refuses a HANDOVER as
// well; this refusal answers it before the arbiter (doc/units/pwr.rst, "Scheduler ports and
// wiring").
// Latency: a refused answer one cycle after the command is taken. Handshakes: valid/ready
// commands (valid held until ready, payload stable); answers one-cycle pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_pwr_ho_refuse #(
  parameter int unsigned NumLanes = 1  // lanes (one command port each)
) (
  input  logic                clk_i,          // core clock
  input  logic                rst_ni,         // core reset
  input  logic                refuse_i,       // level: refuse new handover commands
  // Acquisition side
  input  logic [NumLanes-1:0] acq_valid_i,    // a handover command for lane l
  output logic [NumLanes-1:0] acq_ready_o,
  output logic [NumLanes-1:0] acq_done_o,     // answers (pulses)
  output logic [NumLanes-1:0] acq_refused_o,
  // Arbiter side
  output logic [NumLanes-1:0] arb_valid_o,
  input  logic [NumLanes-1:0] arb_ready_i,
  input  logic [NumLanes-1:0] arb_done_i,     // answers (pulses)
  input  logic [NumLanes-1:0] arb_refused_i
);

  logic [NumLanes-1:0] offered_q;  // offered to the arbiter and not yet taken
  logic [NumLanes-1:0] offered_d;
  logic [NumLanes-1:0] intercept;  // taken here and refused
  logic [NumLanes-1:0] intercept_q;

  always_comb begin : route
    for (int unsigned l = 0; l < NumLanes; l++) begin
      intercept[l]   = acq_valid_i[l] && refuse_i && !offered_q[l];
      arb_valid_o[l] = acq_valid_i[l] && !intercept[l];
      acq_ready_o[l] = intercept[l] || arb_ready_i[l];
      offered_d[l]   = arb_valid_o[l] && !arb_ready_i[l];
    end
  end

  `ACG_FF(offered_q, offered_d, '0, clk_i, rst_ni)
  `ACG_FF(intercept_q, intercept, '0, clk_i, rst_ni)

  assign acq_done_o    = arb_done_i;
  assign acq_refused_o = arb_refused_i | intercept_q;

  // ---- Parameter checks ----------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_lanes, NumLanes >= 1)

  // ---- Assertions ----------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({refuse_i, acq_valid_i, arb_ready_i, arb_done_i,
                                         arb_refused_i}), clk_i, rst_ni)
  for (genvar l = 0; l < NumLanes; l++) begin : gen_check
    // An offer to the arbiter is held until taken (the arbiter's input rule).
    `ACG_ASSERT(arb_valid_held, arb_valid_o[l] && !arb_ready_i[l] |=> arb_valid_o[l], clk_i, rst_ni)
    // No arbiter answer while a refused one is given here: the command was not sent.
    `ACG_ASSERT(answer_single, !(intercept_q[l] && (arb_done_i[l] || arb_refused_i[l])), clk_i,
                rst_ni)
    `ACG_COVER(cover_intercept, intercept[l], clk_i, rst_ni)
  end
`endif

endmodule
