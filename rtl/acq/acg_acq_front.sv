// Acquisition front end: the dwells' store, the input stage, the code load and code RAM, the
// replica generators and the group-correlator core, producing the Z stream of each dwell.
//
// Function: a dwell taken on run_* enters a two-entry store with its block count N = ncoh ncnc
// (one cycle later). The input stage works on the oldest dwell it has not finished, so it reads
// the next dwell's samples while the core still issues the current one; the core and the
// replica take a dwell once the one before has left (its last Z item handshaken), so the
// replica's registers hold a dwell's results at its run_done_o. An entry leaves with the
// handshake of its dwell's last Z item, and z_job_o is the job of the oldest entry. The code
// load is independent of the dwells: the control loads a job's codes into the buffer that no
// running dwell reads.
// Latency: with its samples written and its codes loaded, the first Z item of a dwell follows
// its acceptance by about max(T + 12 + Lr, C T / 8 + 15) cycles (Lr: the read port's
// first-group latency; the prefill), then one item per cycle; run_done_o one cycle after the
// handshake of its last item.
// Handshakes: run, load, DMA read, read-port request and response, and Z: valid/ready, valid
// held with a stable payload until ready. run_done_o and load_done_o are pulses; a dwell's
// results are valid in the cycle of its run_done_o (run_status_o holds until the next one), a
// load's hold until the next load_done_o. rd_abort_o is a pulse.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_front #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type band_status_t = logic,
  parameter type sbuf_rd_req_t = logic,
  parameter type sbuf_rd_rsp_t = logic,
  parameter type dma_rd_req_t = logic,
  parameter type dma_rd_rsp_t = logic,
  localparam int unsigned NB = Cfg.num_bands,
  localparam int unsigned S = Cfg.gc_sections,
  localparam int unsigned NG = acg_acq_pkg::CodeDescMax,
  localparam int unsigned ZW = acg_acq_pkg::zwidth(Cfg),
  localparam int unsigned AW = $clog2(Cfg.gc_taps),
  localparam int unsigned PhaseWidth = acg_pkg::CodeChipWidth + acg_pkg::CodeFracWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Dwells from the control
  input logic run_valid_i,  // a dwell
  output logic run_ready_o,  // taken
  input acg_acq_pkg::acq_job_t run_job_i,  // its job, absolute n0
  output logic run_done_o,  // a dwell's last item has left (pulse)
  output acg_acq_pkg::dwell_status_e run_status_o,  // its outcome
  output logic [NG-1:0][PhaseWidth-1:0] run_rho_end_o,  // P_g(N T): {chip, fraction}
  output logic [NG-1:0] run_wrap_found_o,  // a period start at or after m = H
  output logic [NG-1:0][31:0] run_wrap_m_o,  // its correlator sample m_w
  output logic [NG-1:0][PhaseWidth-1:0] run_wrap_p_o,  // P_g(m_w): {chip, fraction}
  // Code loads from the control
  input logic load_valid_i,  // load a job's codes
  output logic load_ready_o,  // taken
  input acg_acq_pkg::code_desc_t [NG-1:0] load_codes_i,  // code descriptions
  input logic [1:0] load_groups_i,  // log2 G
  input logic load_buf_i,  // code-RAM buffer to write
  output logic load_done_o,  // the load has ended (pulse)
  output logic load_error_o,  // a memory-code read failed
  output logic [acg_pkg::AxiAddrWidth-1:0] load_err_addr_o,  // its request address
  output logic [1:0] load_err_resp_o,  // its response code
  // DMA read client (memory codes)
  output logic dma_rd_req_valid_o,  // a read
  input logic dma_rd_req_ready_i,  // taken
  output dma_rd_req_t dma_rd_req_o,  // address and beats
  input logic dma_rd_rsp_valid_i,  // a beat
  output logic dma_rd_rsp_ready_o,  // taken
  input dma_rd_rsp_t dma_rd_rsp_i,  // data, response, last
  // Band buffers: status and the acquisition read port of each
  input band_status_t [NB-1:0] band_status_i,  // write index and run state
  output logic [NB-1:0] rd_req_valid_o,  // burst request
  input logic [NB-1:0] rd_req_ready_i,  // taken
  output sbuf_rd_req_t rd_req_o,  // start index, groups, tag
  input logic [NB-1:0] rd_rsp_valid_i,  // a group
  output logic [NB-1:0] rd_rsp_ready_o,  // taken
  input sbuf_rd_rsp_t [NB-1:0] rd_rsp_i,  // samples, status, tag, last
  output logic [NB-1:0] rd_abort_o,  // end the current burst (pulse)
  // Z stream to the integrator
  output logic z_valid_o,  // an item
  input logic z_ready_i,  // taken
  output logic [S-1:0][1:0][ZW-1:0] z_o,  // Z_s: [s][0] I, [s][1] Q, signed
  output logic [AW-1:0] z_addr_o,  // d
  output logic z_first_o,  // first item of a dwell
  output acg_acq_pkg::acq_job_t z_job_o,  // the dwell's job, with z_first_o
  output logic z_int_first_o,  // item of the first block of a coherent interval
  output logic z_int_last_o,  // item of the last block of a coherent interval
  output logic z_last_o,  // last item of the dwell
  output logic z_abort_o  // with z_last_o: the dwell ended early, no data
);

  import acg_acq_pkg::*;

  localparam int unsigned GM = Cfg.gc_codes_max;
  localparam int unsigned CodeAW = $clog2(Cfg.acq_code_chips / 64);
  localparam int unsigned Entries = 2;
  localparam int unsigned PtrWidth = 2;  // entry index and wrap bit

  typedef logic [PtrWidth-1:0] ptr_t;

  // Dwell store
  acq_job_t [Entries-1:0] job_q;
  logic [Entries-1:0][31:0] blocks_q;
  logic [31:0] blocks;  // N of the entry written in the cycle before
  ptr_t wr_ptr_q;
  ptr_t vis_ptr_q;  // entries with their block count
  ptr_t in_ptr_q;
  ptr_t core_ptr_q;
  ptr_t out_ptr_q;
  logic accept;
  logic accept_q;
  logic acc_idx_q;
  logic pop;
  // Between the parts
  logic in_end;
  logic core_end;
  logic x_valid;
  logic x_ready;
  logic [1:0] x_sg;
  logic [1:0] x_mg;
  logic x_last;
  logic x_abort;
  dwell_status_e x_status;
  logic [GM-1:0] chunk_valid;
  logic [GM-1:0] chunk_ready;
  logic [GM-1:0][7:0] chunk;
  logic rep_start;
  logic rep_stop;
  logic rep_busy;
  logic code_rd_req;
  logic code_rd_buf;
  logic [CodeAW-1:0] code_rd_addr;
  logic [63:0] code_rd_data;
  logic [GM-1:0][PhaseWidth-1:0] rho_end;
  logic [GM-1:0] wrap_found;
  logic [GM-1:0][31:0] wrap_m;
  logic [GM-1:0][PhaseWidth-1:0] wrap_p;

  // -------------------------------------------------------------------------------------------
  // Dwell store: two entries; N computed in the cycle after the entry is written
  // -------------------------------------------------------------------------------------------
  always_comb begin : store_control
    run_ready_o = (wr_ptr_q - out_ptr_q) != ptr_t'(Entries);
    accept      = run_valid_i && run_ready_o;
    pop         = z_valid_o && z_ready_i && z_last_o;
  end

  // One product for both entries: that of the entry written in the cycle before.
  assign blocks = 32'(job_q[acc_idx_q].ncoh) * 32'(job_q[acc_idx_q].ncnc);

  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    `ACG_FFLNR(job_q[e], run_job_i, accept && (wr_ptr_q[0] == 1'(e)), clk_i)
    `ACG_FFLNR(blocks_q[e], blocks, accept_q && (acc_idx_q == 1'(e)), clk_i)
  end

  `ACG_FF(accept_q, accept, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(acc_idx_q, wr_ptr_q[0], accept, clk_i)
  `ACG_FFL(wr_ptr_q, wr_ptr_q + ptr_t'(1), accept, '0, clk_i, rst_ni)
  `ACG_FFL(vis_ptr_q, vis_ptr_q + ptr_t'(1), accept_q, '0, clk_i, rst_ni)
  `ACG_FFL(in_ptr_q, in_ptr_q + ptr_t'(1), in_end, '0, clk_i, rst_ni)
  `ACG_FFL(core_ptr_q, core_ptr_q + ptr_t'(1), core_end, '0, clk_i, rst_ni)
  `ACG_FFL(out_ptr_q, out_ptr_q + ptr_t'(1), pop, '0, clk_i, rst_ni)

  assign z_job_o = job_q[out_ptr_q[0]];

  // -------------------------------------------------------------------------------------------
  // Input stage
  // -------------------------------------------------------------------------------------------
  acg_acq_input #(
    .Cfg          (Cfg),
    .band_status_t(band_status_t),
    .sbuf_rd_req_t(sbuf_rd_req_t),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t)
  ) u_input (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .run_valid_i   (vis_ptr_q != in_ptr_q),
    .run_job_i     (job_q[in_ptr_q[0]]),
    .run_blocks_i  (blocks_q[in_ptr_q[0]]),
    .run_end_o     (in_end),
    .band_status_i (band_status_i),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req_o),
    .rd_rsp_valid_i(rd_rsp_valid_i),
    .rd_rsp_ready_o(rd_rsp_ready_o),
    .rd_rsp_i      (rd_rsp_i),
    .rd_abort_o    (rd_abort_o),
    .x_valid_o     (x_valid),
    .x_ready_i     (x_ready),
    .x_sg_o        (x_sg),
    .x_mg_o        (x_mg),
    .x_last_o      (x_last),
    .x_abort_o     (x_abort),
    .x_status_o    (x_status)
  );

  // -------------------------------------------------------------------------------------------
  // Code load and code RAM
  // -------------------------------------------------------------------------------------------
  acg_acq_codeload #(
    .Cfg         (Cfg),
    .dma_rd_req_t(dma_rd_req_t),
    .dma_rd_rsp_t(dma_rd_rsp_t)
  ) u_codeload (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .load_valid_i      (load_valid_i),
    .load_ready_o      (load_ready_o),
    .load_codes_i      (load_codes_i),
    .load_groups_i     (load_groups_i),
    .load_buf_i        (load_buf_i),
    .load_done_o       (load_done_o),
    .load_error_o      (load_error_o),
    .load_err_addr_o   (load_err_addr_o),
    .load_err_resp_o   (load_err_resp_o),
    .dma_rd_req_valid_o(dma_rd_req_valid_o),
    .dma_rd_req_ready_i(dma_rd_req_ready_i),
    .dma_rd_req_o      (dma_rd_req_o),
    .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
    .dma_rd_rsp_ready_o(dma_rd_rsp_ready_o),
    .dma_rd_rsp_i      (dma_rd_rsp_i),
    .code_rd_req_i     (code_rd_req),
    .code_rd_buf_i     (code_rd_buf),
    .code_rd_addr_i    (code_rd_addr),
    .code_rd_data_o    (code_rd_data)
  );

  // -------------------------------------------------------------------------------------------
  // Replica generators
  // -------------------------------------------------------------------------------------------
  acg_acq_replica #(
    .Cfg(Cfg)
  ) u_replica (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (rep_start),
    .stop_i        (rep_stop),
    .job_i         (job_q[core_ptr_q[0]]),
    .blocks_i      (blocks_q[core_ptr_q[0]]),
    .busy_o        (rep_busy),
    .chunk_valid_o (chunk_valid),
    .chunk_ready_i (chunk_ready),
    .chunk_o       (chunk),
    .code_rd_req_o (code_rd_req),
    .code_rd_buf_o (code_rd_buf),
    .code_rd_addr_o(code_rd_addr),
    .code_rd_data_i(code_rd_data),
    .rho_end_o     (rho_end),
    .wrap_found_o  (wrap_found),
    .wrap_m_o      (wrap_m),
    .wrap_p_o      (wrap_p)
  );

  // Results of groups beyond gc_codes_max read as zero.
  always_comb begin : results
    run_rho_end_o    = '0;
    run_wrap_found_o = '0;
    run_wrap_m_o     = '0;
    run_wrap_p_o     = '0;
    for (int unsigned g = 0; g < GM; g++) begin
      run_rho_end_o[g]    = rho_end[g];
      run_wrap_found_o[g] = wrap_found[g];
      run_wrap_m_o[g]     = wrap_m[g];
      run_wrap_p_o[g]     = wrap_p[g];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Group-correlator core
  // -------------------------------------------------------------------------------------------
  acg_acq_gc #(
    .Cfg(Cfg)
  ) u_gc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .run_valid_i  ((vis_ptr_q != core_ptr_q) && (out_ptr_q == core_ptr_q) && !rep_busy),
    .job_i        (job_q[core_ptr_q[0]]),
    .run_end_o    (core_end),
    .rep_start_o  (rep_start),
    .rep_stop_o   (rep_stop),
    .x_valid_i    (x_valid),
    .x_ready_o    (x_ready),
    .x_sg_i       (x_sg),
    .x_mg_i       (x_mg),
    .x_last_i     (x_last),
    .x_abort_i    (x_abort),
    .x_status_i   (x_status),
    .chunk_valid_i(chunk_valid),
    .chunk_ready_o(chunk_ready),
    .chunk_i      (chunk),
    .z_valid_o    (z_valid_o),
    .z_ready_i    (z_ready_i),
    .z_o          (z_o),
    .z_addr_o     (z_addr_o),
    .z_first_o    (z_first_o),
    .z_int_first_o(z_int_first_o),
    .z_int_last_o (z_int_last_o),
    .z_last_o     (z_last_o),
    .z_abort_o    (z_abort_o),
    .done_o       (run_done_o),
    .status_o     (run_status_o)
  );

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_groups, GM <= NG)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(run_known, !$isunknown({run_valid_i, load_valid_i, z_ready_i}), clk_i, rst_ni)
  `ACG_ASSUME(run_valid_held, run_valid_i && !run_ready_o |=> run_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(run_stable, run_valid_i && !run_ready_o |=> $stable(run_job_i), clk_i, rst_ni)
  `ACG_ASSERT(store_in_bounds, (wr_ptr_q - out_ptr_q) <= ptr_t'(Entries), clk_i, rst_ni)
  // The parts take the dwells in order: out <= core <= in <= visible <= written.
  ptr_t chk_in_used;
  ptr_t chk_core_used;
  ptr_t chk_vis_used;

  assign chk_in_used   = in_ptr_q - out_ptr_q;
  assign chk_core_used = core_ptr_q - out_ptr_q;
  assign chk_vis_used  = vis_ptr_q - out_ptr_q;

  `ACG_ASSERT(core_not_past_input, chk_core_used <= chk_in_used, clk_i, rst_ni)
  `ACG_ASSERT(input_not_past_visible, chk_in_used <= chk_vis_used, clk_i, rst_ni)
  `ACG_ASSERT(visible_not_past_written, (wr_ptr_q - vis_ptr_q) <= ptr_t'(1), clk_i, rst_ni)
  `ACG_ASSERT(pop_has_entry, pop |-> (wr_ptr_q != out_ptr_q), clk_i, rst_ni)
  `ACG_ASSERT(
    z_job_first,
    z_valid_o && z_first_o |-> (out_ptr_q == core_ptr_q) || ((out_ptr_q + ptr_t'(1)) == core_ptr_q),
    clk_i, rst_ni)
`endif

endmodule
