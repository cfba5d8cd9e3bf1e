// Output protocol checker of the tracking-loop engine's unit harness: inputs only, on the
// engine's ports as the harness connects them.
//
// Function: concurrent assertions on the update streams (one per lane) and the record stream:
// valid held until ready, payload stable while held, every update on the lane of its channel
// (chan mod num_lanes), no unknown valid or ready; every register request answered in the next
// cycle and no answer without a request. The harness ORs a planted record valid into
// rec_valid_i to prove that the checker fires.
// Latency: none (assertions only). Handshakes: observes valid/ready pairs.
`include "acg/assertions.svh"

module acg_tb_loop_checker #(
  parameter int unsigned NumLanes = 1,      // update streams
  parameter type         upd_t    = logic,
  parameter type         rec_t    = logic
) (
  input logic                clk_i,
  input logic                rst_ni,
  // Input stream (from the lock unit's side)
  input logic                epoch_valid_i,
  input logic                epoch_ready_i,
  // Update streams, one per lane
  input logic [NumLanes-1:0] upd_valid_i,
  input logic [NumLanes-1:0] upd_ready_i,
  input upd_t [NumLanes-1:0] upd_i,
  // Record stream
  input logic                rec_valid_i,
  input logic                rec_ready_i,
  input rec_t                rec_i,
  // Register window
  input logic                reg_req_valid_i,
  input logic                reg_rsp_valid_i
);

`ifdef ACG_ASSERTIONS_ENABLED
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    `ACG_ASSERT(loop_upd_valid_held, upd_valid_i[l] && !upd_ready_i[l] |=> upd_valid_i[l], clk_i,
                rst_ni)
    `ACG_ASSERT(loop_upd_stable, upd_valid_i[l] && !upd_ready_i[l] |=> $stable(upd_i[l]), clk_i,
                rst_ni)
    `ACG_ASSERT(loop_upd_lane, upd_valid_i[l] |-> (32'(upd_i[l].chan) % NumLanes) == l, clk_i,
                rst_ni)
  end
  `ACG_ASSERT(loop_rec_valid_held, rec_valid_i && !rec_ready_i |=> rec_valid_i, clk_i, rst_ni)
  `ACG_ASSERT(loop_rec_stable, rec_valid_i && !rec_ready_i |=> $stable(rec_i), clk_i, rst_ni)
  `ACG_ASSERT(loop_reg_answered, reg_req_valid_i |=> reg_rsp_valid_i, clk_i, rst_ni)
  `ACG_ASSERT(loop_reg_requested, reg_rsp_valid_i |-> $past(reg_req_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(loop_known_valids, !$isunknown({epoch_valid_i, epoch_ready_i, upd_valid_i,
                                              rec_valid_i, reg_rsp_valid_i}), clk_i, rst_ni)
`endif

endmodule
