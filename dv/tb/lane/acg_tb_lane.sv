// Test harness of acg_lane (with its code generator and channel state RAM) in the
// configuration of the file list (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core clock; a sample-buffer read port model and a write-index
// generator per band; the test scheduler acg_tb_slot_stub playing a grant script; epoch-output
// back-pressure in eo_stall_pct_i percent of the cycles. The channel state RAM commands, loop
// updates, profiles and memory-code writes come from the test. Every transfer the test checks
// (grant, slot done, epoch output, RAM command) increments a counter next to a copy of its
// payload and its cycle number, so that a monitor wakes once per transfer, not per cycle.
// Measures: cycles with busy_o, and cycles without busy_o between two slots while the next
// grant had already been taken (idle arithmetic cycles between back-to-back slots).
// Checks: output valid/ready stability, one slot_done per grant, a cycle watchdog.
`include "acg/assertions.svh"

module acg_tb_lane
  import acg_pkg::*;
  import acg_tb_lane_pkg::*;
(
  input logic rst_ni,  // reset, active low
  output logic cfg_wearable_o,  // configuration built
  output logic [31:0] cycle_o,  // cycles since reset
  input logic [31:0] watchdog_cycles_i,  // 0 = no limit
  // Band stimulus and writers
  input logic stim_load_i,  // load stim_b<b>.hex
  input logic [Cfg.num_bands-1:0] band_running_i,
  input logic [Cfg.num_bands-1:0] wr_load_i,
  input sample_idx_t [Cfg.num_bands-1:0] wr_load_idx_i,
  input logic [Cfg.num_bands-1:0][15:0] wr_period_i,  // cycles per word
  output sample_idx_t [Cfg.num_bands-1:0] wr_idx_o,
  input logic [7:0] rsp_stall_pct_i,  // read-port issue stalls
  input logic [7:0] eo_stall_pct_i,  // epoch-output ready low
  output logic [31:0] groups_bad_o,  // groups not SbufOk, all bands
  output logic [31:0] aborts_o,  // read-burst aborts, all bands
  output sample_idx_t [Cfg.num_bands-1:0] first_bad_idx_o,  // first non-Ok group
  // Channel state RAM commands, loop updates, profiles, memory codes (from the test)
  input logic ram_cmd_valid_i,
  output logic ram_cmd_ready_o,
  input chan_ram_cmd_t ram_cmd_i,
  output logic ram_rdback_valid_o,
  output chan_rdback_t ram_rdback_o,
  output logic [31:0] ram_cmd_count_o,  // RAM commands taken
  output logic [31:0] ram_cmd_cycle_o,  // cycle of the last one
  input logic loop_upd_valid_i,
  output logic loop_upd_ready_o,
  input loop_upd_t loop_upd_i,
  input finger_func_t [Cfg.num_profiles-1:0][Cfg.num_fingers-1:0] profiles_i,
  input logic mcode_wr_valid_i,
  output logic mcode_wr_ready_o,
  input mcode_wr_t mcode_wr_i,
  // Test scheduler
  input logic script_load_i,  // load grants.hex
  input logic [15:0] script_len_i,
  input logic run_i,
  input logic skip_i,  // skip unready entries
  input logic arm_valid_i,
  input chan_idx_t arm_chan_i,
  input logic arm_band_i,
  input sample_idx_t arm_idx_i,
  output logic done_o,
  // Transfer monitors
  output logic [31:0] gr_count_o,
  output slot_grant_t gr_data_o,
  output logic [31:0] gr_cycle_o,
  output logic [31:0] sd_count_o,
  output slot_done_t sd_data_o,
  output logic [31:0] sd_cycle_o,
  output logic [31:0] eo_count_o,
  output epoch_out_t eo_data_o,
  output logic [31:0] eo_cycle_o,
  output logic [31:0] ld_count_o,  // slot loads (probe)
  output chan_idx_t ld_chan_o,  // channel of the last
  output logic [31:0] ld_cycle_o,  // its cycle
  // Measurements
  output logic [31:0] busy_cycles_o,
  output logic [31:0] idle_between_slots_o
);

  logic clk;
  acg_tb_clk_gen #(.Name("clk")) u_clk_gen (.clk_o(clk));

  assign cfg_wearable_o = (Cfg.num_lanes == 1) && (Cfg.lane_samples == 4);

  // ---- Lane signals ------------------------------------------------------------------------
  logic                             slot_grant_valid;
  logic                             slot_grant_ready;
  slot_grant_t                      slot_grant;
  logic                             slot_done_valid;
  slot_done_t                       slot_done;
  logic         [Cfg.num_bands-1:0] rd_req_valid;
  logic         [Cfg.num_bands-1:0] rd_req_ready;
  sbuf_rd_req_t                     rd_req;
  logic         [Cfg.num_bands-1:0] rd_rsp_valid;
  logic         [Cfg.num_bands-1:0] rd_rsp_ready;
  sbuf_rd_rsp_t [Cfg.num_bands-1:0] rd_rsp;
  logic         [Cfg.num_bands-1:0] rd_abort;
  logic                             epoch_out_valid;
  logic                             epoch_out_ready;
  epoch_out_t                       epoch_out;
  logic                             busy;
  logic                             loop_upd_stored;

  acg_lane #(
    .Cfg           (Cfg),
    .slot_grant_t  (slot_grant_t),
    .slot_done_t   (slot_done_t),
    .sbuf_rd_req_t (sbuf_rd_req_t),
    .sbuf_rd_rsp_t (sbuf_rd_rsp_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .loop_upd_t    (loop_upd_t),
    .mcode_wr_t    (mcode_wr_t),
    .epoch_out_t   (epoch_out_t)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .slot_grant_valid_i(slot_grant_valid),
    .slot_grant_ready_o(slot_grant_ready),
    .slot_grant_i      (slot_grant),
    .slot_done_valid_o (slot_done_valid),
    .slot_done_o       (slot_done),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready),
    .rd_req_o          (rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid),
    .rd_rsp_ready_o    (rd_rsp_ready),
    .rd_rsp_i          (rd_rsp),
    .rd_abort_o        (rd_abort),
    .ram_cmd_valid_i   (ram_cmd_valid_i),
    .ram_cmd_ready_o   (ram_cmd_ready_o),
    .ram_cmd_i         (ram_cmd_i),
    .ram_rdback_valid_o(ram_rdback_valid_o),
    .ram_rdback_o      (ram_rdback_o),
    .loop_upd_valid_i  (loop_upd_valid_i),
    .loop_upd_ready_o  (loop_upd_ready_o),
    .loop_upd_i        (loop_upd_i),
    .loop_upd_stored_o (loop_upd_stored),
    .profiles_i        (profiles_i),
    .mcode_wr_valid_i  (mcode_wr_valid_i),
    .mcode_wr_ready_o  (mcode_wr_ready_o),
    .mcode_wr_i        (mcode_wr_i),
    .epoch_out_valid_o (epoch_out_valid),
    .epoch_out_ready_i (epoch_out_ready),
    .epoch_out_o       (epoch_out),
    .busy_o            (busy)
  );

  // ---- Bands: write index and read port ----------------------------------------------------
  logic [Cfg.num_bands-1:0][31:0] groups_bad;
  logic [Cfg.num_bands-1:0][31:0] aborts;

  for (genvar b = 0; b < Cfg.num_bands; b++) begin : gen_band
    logic [31:0] bursts;
    logic [31:0] groups_ok;
    logic [31:0] stall_cycles;

    acg_tb_band_writer u_writer (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .wr_load_i    (wr_load_i[b]),
      .wr_load_idx_i(wr_load_idx_i[b]),
      .wr_period_i  (wr_period_i[b]),
      .wr_idx_o     (wr_idx_o[b])
    );

    acg_tb_sbuf_port #(
      .Cfg          (Cfg),
      .sbuf_rd_req_t(sbuf_rd_req_t),
      .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
      .Band         (b)
    ) u_port (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .load_i         (stim_load_i),
      .running_i      (band_running_i[b]),
      .wr_idx_i       (wr_idx_o[b]),
      .stall_pct_i    (rsp_stall_pct_i),
      .rd_req_valid_i (rd_req_valid[b]),
      .rd_req_ready_o (rd_req_ready[b]),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid[b]),
      .rd_rsp_ready_i (rd_rsp_ready[b]),
      .rd_rsp_o       (rd_rsp[b]),
      .rd_abort_i     (rd_abort[b]),
      .bursts_o       (bursts),
      .groups_ok_o    (groups_ok),
      .groups_bad_o   (groups_bad[b]),
      .aborts_o       (aborts[b]),
      .stall_cycles_o (stall_cycles),
      .first_bad_idx_o(first_bad_idx_o[b])
    );
  end

  always_comb begin : sum_bands
    groups_bad_o = '0;
    aborts_o = '0;
    for (int unsigned b = 0; b < Cfg.num_bands; b++) begin
      groups_bad_o += groups_bad[b];
      aborts_o += aborts[b];
    end
  end

  // ---- Test scheduler ----------------------------------------------------------------------
  logic [31:0] grants;
  logic [31:0] dones;

  acg_tb_slot_stub #(
    .Cfg         (Cfg),
    .slot_grant_t(slot_grant_t),
    .slot_done_t (slot_done_t)
  ) u_stub (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .load_i            (script_load_i),
    .script_len_i      (script_len_i),
    .run_i             (run_i),
    .skip_i            (skip_i),
    .arm_valid_i       (arm_valid_i),
    .arm_chan_i        (arm_chan_i),
    .arm_band_i        (arm_band_i),
    .arm_idx_i         (arm_idx_i),
    .wr_idx_i          (wr_idx_o),
    .slot_grant_valid_o(slot_grant_valid),
    .slot_grant_ready_i(slot_grant_ready),
    .slot_grant_o      (slot_grant),
    .slot_done_valid_i (slot_done_valid),
    .slot_done_i       (slot_done),
    .done_o            (done_o),
    .grants_o          (grants),
    .dones_o           (dones)
  );

  // ---- Epoch-output back-pressure ----------------------------------------------------------
  always_ff @(posedge clk) epoch_out_ready <= ($urandom % 100) >= eo_stall_pct_i;

  // ---- Transfer monitors and measurements --------------------------------------------------
  logic grant_taken;
  logic [31:0] open_slots;

  assign grant_taken = slot_grant_valid && slot_grant_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_o <= '0;
      gr_count_o <= '0;
      gr_data_o <= '0;
      gr_cycle_o <= '0;
      sd_count_o <= '0;
      sd_data_o <= '0;
      sd_cycle_o <= '0;
      eo_count_o <= '0;
      eo_data_o <= '0;
      eo_cycle_o <= '0;
      ram_cmd_count_o <= '0;
      ram_cmd_cycle_o <= '0;
      busy_cycles_o <= '0;
      idle_between_slots_o <= '0;
      open_slots <= '0;
    end else begin
      cycle_o <= cycle_o + 1;
      if (grant_taken) begin
        gr_count_o <= gr_count_o + 1;
        gr_data_o  <= slot_grant;
        gr_cycle_o <= cycle_o;
      end
      if (slot_done_valid) begin
        sd_count_o <= sd_count_o + 1;
        sd_data_o  <= slot_done;
        sd_cycle_o <= cycle_o;
      end
      if (epoch_out_valid && epoch_out_ready) begin
        eo_count_o <= eo_count_o + 1;
        eo_data_o  <= epoch_out;
        eo_cycle_o <= cycle_o;
      end
      if (ram_cmd_valid_i && ram_cmd_ready_o) begin
        ram_cmd_count_o <= ram_cmd_count_o + 1;
        ram_cmd_cycle_o <= cycle_o;
      end
      open_slots <= open_slots + 32'(grant_taken) - 32'(slot_done_valid);
      if (busy) busy_cycles_o <= busy_cycles_o + 1;
      // Idle between slots: no channel in the arithmetic stages while a further slot is
      // granted behind the one in flight.
      if (!busy && open_slots >= 2) idle_between_slots_o <= idle_between_slots_o + 1;
      if (watchdog_cycles_i != 0 && cycle_o >= watchdog_cycles_i) begin
        $fatal(1, "%m: cycle watchdog: %0d cycles", cycle_o);
      end
    end
  end

  // ---- Passive probe: the channel state RAM slot load ---------------------------------------
  // The lane samples a channel's host-pending mark in the cycle it requests the slot load
  // (doc/units/chanram.rst); the test needs that cycle to know at which boundary a host commit
  // must apply. Read only.
  localparam int unsigned LocalChanWidth = $clog2(Cfg.num_channels / Cfg.num_lanes);
  logic probe_ld_req;
  logic [LocalChanWidth-1:0] probe_ld_chan;
  assign probe_ld_req  = u_dut.ld_req;
  assign probe_ld_chan = u_dut.ld_chan;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_count_o <= '0;
      ld_chan_o  <= '0;
      ld_cycle_o <= '0;
    end else if (probe_ld_req) begin
      ld_count_o <= ld_count_o + 1;
      ld_chan_o  <= chan_idx_t'(probe_ld_chan) * chan_idx_t'(Cfg.num_lanes);
      ld_cycle_o <= cycle_o;
    end
  end

  // ---- Protocol checks of the lane's outputs -----------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(eo_valid_held, epoch_out_valid && !epoch_out_ready |=> epoch_out_valid, clk, rst_ni)
  `ACG_ASSERT(eo_data_stable, epoch_out_valid && !epoch_out_ready |=> $stable(epoch_out), clk,
              rst_ni)
  for (genvar b = 0; b < Cfg.num_bands; b++) begin : gen_req_checks
    `ACG_ASSERT(req_valid_held, rd_req_valid[b] && !rd_req_ready[b] |=> rd_req_valid[b], clk,
                rst_ni)
    `ACG_ASSERT(req_data_stable, rd_req_valid[b] && !rd_req_ready[b] |=> $stable(rd_req), clk,
                rst_ni)
  end
  `ACG_ASSERT(done_after_grant, slot_done_valid |-> open_slots != 0, clk, rst_ni)
  `ACG_ASSERT(known_outputs, !$isunknown({slot_grant_ready, slot_done_valid, epoch_out_valid,
                                          rd_req_valid, rd_abort, ram_cmd_ready_o, busy}), clk,
              rst_ni)
  // An update is stored only when the lane takes it.
  `ACG_ASSERT(stored_taken, loop_upd_stored |-> loop_upd_valid_i && loop_upd_ready_o, clk, rst_ni)
`endif

  logic unused_stored;
  assign unused_stored = loop_upd_stored;

endmodule
