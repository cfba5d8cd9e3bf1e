// Protocol checker of the acquisition unit's own output interfaces in its harness: inputs only,
// connected to the unit's ports, no hierarchical path.
//
// Rules (doc/interfaces.rst, "Unit interfaces" and "Group-correlator acquisition: acg_acq"):
// on the map port, the DMA read client and every lane's handover command port, valid holds
// until ready and the payload is stable meanwhile; a DMA read asks for 1 to 255 beats at a
// 16-byte aligned address; at most one handover command is outstanding in the unit (offered or
// taken and not yet answered by its lane's done or refused pulse), so no command is offered
// while another waits for its answer (the answer's own cycle excepted); every register request is answered by exactly one
// response within two cycles, and no response comes without a request.
`include "acg/assertions.svh"

module acg_tb_acq_checker #(
  parameter int unsigned MapBits  = 129,  // rec_beat_t
  parameter int unsigned DmaBits  = 48,   // dma_rd_req_t
  parameter int unsigned CmdBits  = 8,    // host_cmd_t
  parameter int unsigned NumLanes = 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                map_valid_i,
  input logic                map_ready_i,
  input logic [ MapBits-1:0] map_i,
  input logic                dma_req_valid_i,
  input logic                dma_req_ready_i,
  input logic [ DmaBits-1:0] dma_req_i,        // {addr[39:0], beats[7:0]}
  input logic [NumLanes-1:0] ho_valid_i,
  input logic [NumLanes-1:0] ho_ready_i,
  input logic [ CmdBits-1:0] ho_cmd_i,
  input logic [NumLanes-1:0] ho_done_i,
  input logic [NumLanes-1:0] ho_refused_i,
  input logic                reg_req_valid_i,
  input logic                reg_rsp_valid_i
);

  // Handover commands taken and not yet answered, over all lanes.
  logic [1:0] ho_open_q;
  logic [1:0] ho_open_d;
  logic [2:0] reg_age_q;  // cycles since the open register request, 0 when none
  logic       reg_open_q;

  always_comb begin : count_open
    ho_open_d = ho_open_q + 2'($countones(ho_valid_i & ho_ready_i)) -
      2'($countones(ho_done_i | ho_refused_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : track
    if (!rst_ni) begin
      ho_open_q  <= '0;
      reg_open_q <= 1'b0;
      reg_age_q  <= '0;
    end else begin
      ho_open_q <= ho_open_d;
      if (reg_req_valid_i) begin
        reg_open_q <= 1'b1;
        reg_age_q  <= '0;
      end else if (reg_rsp_valid_i) begin
        reg_open_q <= 1'b0;
      end else if (reg_open_q && reg_age_q != '1) begin
        reg_age_q <= reg_age_q + 3'd1;
      end
    end
  end

`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(acq_map_valid_held, map_valid_i && !map_ready_i |=> map_valid_i, clk_i, rst_ni)
  `ACG_ASSERT(acq_map_payload_stable, map_valid_i && !map_ready_i |=> $stable(map_i), clk_i, rst_ni)
  `ACG_ASSERT(acq_dma_valid_held, dma_req_valid_i && !dma_req_ready_i |=> dma_req_valid_i, clk_i,
              rst_ni)
  `ACG_ASSERT(acq_dma_payload_stable, dma_req_valid_i && !dma_req_ready_i |=> $stable(dma_req_i),
              clk_i, rst_ni)
  `ACG_ASSERT(acq_dma_beats_legal, dma_req_valid_i |-> (dma_req_i[7:0] != '0), clk_i, rst_ni)
  `ACG_ASSERT(acq_dma_addr_aligned, dma_req_valid_i |-> (dma_req_i[11:8] == '0), clk_i, rst_ni)
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    `ACG_ASSERT(acq_ho_valid_held, ho_valid_i[l] && !ho_ready_i[l] |=> ho_valid_i[l], clk_i, rst_ni)
    `ACG_ASSERT(acq_ho_payload_stable, ho_valid_i[l] && !ho_ready_i[l] |=> $stable(ho_cmd_i), clk_i,
                rst_ni)
  end
  `ACG_ASSERT(acq_ho_one_valid, $onehot0(ho_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(acq_ho_one_outstanding,
              (ho_valid_i != '0) |-> (ho_open_q == '0) || ((ho_done_i | ho_refused_i) != '0),
              clk_i, rst_ni)
  `ACG_ASSERT(acq_ho_answer_expected, (ho_done_i | ho_refused_i) != '0 |-> (ho_open_q != '0),
              clk_i, rst_ni)
  `ACG_ASSERT(acq_reg_rsp_expected, reg_rsp_valid_i |-> reg_open_q && !reg_req_valid_i, clk_i,
              rst_ni)
  `ACG_ASSERT(acq_reg_rsp_timely, reg_open_q |-> (reg_age_q < 3'd2), clk_i, rst_ni)
  `ACG_ASSERT(acq_reg_one_open, reg_req_valid_i |-> !reg_open_q || reg_rsp_valid_i, clk_i, rst_ni)
`endif

endmodule
