// Test harness of acg_sched (one lane's channel scheduler) in the configuration of the file
// list (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core clock; a write-index generator per band feeding band_status_i;
// the lane model acg_tb_lane_stub and the channel state RAM model acg_tb_chanram_stub around
// the scheduler; host commands (HANDOVER among them), the handover pool bits, loop updates and
// the power hooks (drain_i, park_stop_i) come from the test. Every transfer the test checks (grant, slot done, RAM command, command answer,
// event) increments a counter next to a copy of its payload and its cycle number, so that a
// monitor wakes once per transfer. A grant also reports the cycle its payload was first offered
// (the scheduler's decision) and the write indices then; parked_o is passed through.
// Checks: grant valid/payload held until taken, one answer per accepted command, a cycle
// watchdog.
`include "acg/assertions.svh"

module acg_tb_sched
  import acg_pkg::*;
  import acg_tb_lane_pkg::*;
#(
  parameter int unsigned LaneIdx = 0  // lane whose scheduler is tested
) (
  input logic rst_ni,  // reset, active low
  output logic cfg_wearable_o,  // configuration built
  output logic [31:0] cycle_o,  // cycles since reset
  input logic [31:0] watchdog_cycles_i,  // 0 = no limit
  // Host commands
  input logic host_cmd_valid_i,
  output logic host_cmd_ready_o,
  input host_cmd_t host_cmd_i,
  input logic [Cfg.num_channels/Cfg.num_lanes-1:0] ho_pool_i,  // handover pool bit per channel
  output logic [31:0] cmd_taken_o,  // commands taken
  output logic [31:0] cmd_done_o,  // done pulses
  output logic [31:0] cmd_refused_o,  // refused pulses
  output logic [31:0] cmd_answer_cycle_o,  // cycle of the last answer
  output logic [31:0] readback_count_o,  // readback pulses
  output readback_t readback_data_o,  // the last readback
  // Loop updates stored in the lane's loop shadow (the loop gate's input), from the test
  input logic loop_upd_valid_i,  // pulse: update stored
  input loop_upd_t loop_upd_i,  // channel, target epoch, NCO words
  // Power hooks
  input logic drain_i,  // level: no slot that opens an epoch
  input logic park_stop_i,  // pulse: starting and running channels to ChanQuiesced
  output logic parked_o,  // the scheduler's parked_o
  // Bands
  input logic [Cfg.num_bands-1:0] band_running_i,
  input logic [Cfg.num_bands-1:0] wr_load_i,
  input sample_idx_t [Cfg.num_bands-1:0] wr_load_idx_i,
  input logic [Cfg.num_bands-1:0][15:0] wr_period_i,  // cycles per word
  input logic [Cfg.num_bands-1:0][5:0] band_decim_i,  // decimation factor D
  input logic [Cfg.mcode_slots-1:0] mcode_loaded_i,  // memory-code slots written since reset
  output sample_idx_t [Cfg.num_bands-1:0] wr_idx_o,
  // Lane and channel RAM models
  input logic stub_load_i,  // load lane_stub.hex
  input logic [7:0] gap_cycles_i,  // idle cycles per slot
  input logic [Cfg.num_channels/Cfg.num_lanes-1:0] chan_band_i,  // band of each channel
  input logic [7:0] ram_stall_pct_i,
  output logic [31:0] busy_cycles_o,
  output logic [31:0] slots_o,  // slots the lane ended
  output logic [31:0] stub_errors_o,
  output logic [31:0] ram_count_o,  // RAM commands taken
  output chan_ram_cmd_t ram_data_o,
  output logic [31:0] ram_cycle_o,
  // Transfer monitors
  output logic [31:0] gr_count_o,
  output logic [31:0] granted_pulses_o,  // slot_granted_o pulses
  output slot_grant_t gr_data_o,
  output logic [31:0] gr_cycle_o,  // cycle taken
  output logic [31:0] gr_offer_cycle_o,  // cycle first offered
  output sample_idx_t [Cfg.num_bands-1:0] gr_wr_idx_o,  // write indices then
  output logic [31:0] sd_count_o,
  output slot_done_t sd_data_o,
  output logic [31:0] sd_cycle_o,
  output chan_state_e [Cfg.num_channels/Cfg.num_lanes-1:0] chan_state_o,
  output logic [31:0] overrun_events_o,
  output logic [31:0] cfg_error_events_o
);

  logic clk;
  acg_tb_clk_gen #(.Name("clk")) u_clk_gen (.clk_o(clk));

  assign cfg_wearable_o = (Cfg.num_lanes == 1) && (Cfg.lane_samples == 4);

  // ---- Scheduler ---------------------------------------------------------------------------
  logic                              host_cmd_done;
  logic                              host_cmd_refused;
  logic                              readback_valid;
  readback_t                         readback;
  logic                              ram_cmd_valid;
  logic                              ram_cmd_ready;
  chan_ram_cmd_t                     ram_cmd;
  logic                              ram_rdback_valid;
  chan_rdback_t                      ram_rdback;
  logic                              slot_grant_valid;
  logic                              slot_grant_ready;
  slot_grant_t                       slot_grant;
  logic                              slot_done_valid;
  slot_done_t                        slot_done;
  logic                              slot_granted;
  band_status_t  [Cfg.num_bands-1:0] band_status;
  logic                              evt_overrun;
  logic                              evt_cfg_error;

  for (genvar b = 0; b < Cfg.num_bands; b++) begin : gen_band
    acg_tb_band_writer u_writer (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .wr_load_i    (wr_load_i[b]),
      .wr_load_idx_i(wr_load_idx_i[b]),
      .wr_period_i  (wr_period_i[b]),
      .wr_idx_o     (wr_idx_o[b])
    );
    assign band_status[b].running = band_running_i[b];
    assign band_status[b].wr_idx  = wr_idx_o[b];
  end

  acg_sched #(
    .Cfg           (Cfg),
    .host_cmd_t    (host_cmd_t),
    .readback_t    (readback_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .slot_grant_t  (slot_grant_t),
    .slot_done_t   (slot_done_t),
    .band_status_t (band_status_t),
    .loop_upd_t    (loop_upd_t),
    .LaneIdx       (LaneIdx)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .host_cmd_valid_i  (host_cmd_valid_i),
    .host_cmd_ready_o  (host_cmd_ready_o),
    .host_cmd_i        (host_cmd_i),
    .host_cmd_done_o   (host_cmd_done),
    .host_cmd_refused_o(host_cmd_refused),
    .readback_valid_o  (readback_valid),
    .readback_o        (readback),
    .ram_cmd_valid_o   (ram_cmd_valid),
    .ram_cmd_ready_i   (ram_cmd_ready),
    .ram_cmd_o         (ram_cmd),
    .ram_rdback_valid_i(ram_rdback_valid),
    .ram_rdback_i      (ram_rdback),
    .slot_grant_valid_o(slot_grant_valid),
    .slot_grant_ready_i(slot_grant_ready),
    .slot_grant_o      (slot_grant),
    .slot_done_valid_i (slot_done_valid),
    .slot_done_i       (slot_done),
    .slot_granted_o    (slot_granted),
    .loop_upd_valid_i  (loop_upd_valid_i),
    .loop_upd_i        (loop_upd_i),
    .band_status_i     (band_status),
    .band_decim_i      (band_decim_i),
    .mcode_loaded_i    (mcode_loaded_i),
    .ho_pool_i         (ho_pool_i),
    .chan_state_o      (chan_state_o),
    .evt_overrun_o     (evt_overrun),
    .evt_cfg_error_o   (evt_cfg_error),
    .drain_i           (drain_i),
    .parked_o          (parked_o),
    .park_stop_i       (park_stop_i)
  );

  // ---- Lane and channel RAM models ---------------------------------------------------------

  acg_tb_lane_stub #(
    .Cfg         (Cfg),
    .slot_grant_t(slot_grant_t),
    .slot_done_t (slot_done_t),
    .LaneIdx     (LaneIdx)
  ) u_lane (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .load_i            (stub_load_i),
    .gap_cycles_i      (gap_cycles_i),
    .wr_idx_i          (wr_idx_o),
    .chan_band_i       (chan_band_i),
    .slot_grant_valid_i(slot_grant_valid),
    .slot_grant_ready_o(slot_grant_ready),
    .slot_grant_i      (slot_grant),
    .slot_done_valid_o (slot_done_valid),
    .slot_done_o       (slot_done),
    .busy_cycles_o     (busy_cycles_o),
    .slots_o           (slots_o),
    .errors_o          (stub_errors_o)
  );

  acg_tb_chanram_stub #(
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t)
  ) u_chanram (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .stall_pct_i       (ram_stall_pct_i),
    .ram_cmd_valid_i   (ram_cmd_valid),
    .ram_cmd_ready_o   (ram_cmd_ready),
    .ram_cmd_i         (ram_cmd),
    .ram_rdback_valid_o(ram_rdback_valid),
    .ram_rdback_o      (ram_rdback),
    .cmd_count_o       (ram_count_o),
    .cmd_data_o        (ram_data_o),
    .cmd_cycle_o       (ram_cycle_o)
  );

  // ---- Transfer monitors -------------------------------------------------------------------
  logic                            grant_taken;
  logic                            offer_new;  // a new grant payload is on the port this cycle
  logic                            grant_valid_q;
  logic                            grant_taken_q;
  logic        [             31:0] offer_cycle;
  sample_idx_t [Cfg.num_bands-1:0] offer_wr_idx;
  logic        [             31:0] cmds_open;  // commands taken and not yet answered

  assign grant_taken = slot_grant_valid && slot_grant_ready;
  assign offer_new   = slot_grant_valid && (!grant_valid_q || grant_taken_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_o <= '0;
      grant_valid_q <= 1'b0;
      grant_taken_q <= 1'b0;
      offer_cycle <= '0;
      offer_wr_idx <= '0;
      gr_count_o <= '0;
      granted_pulses_o <= '0;
      gr_data_o <= '0;
      gr_cycle_o <= '0;
      gr_offer_cycle_o <= '0;
      gr_wr_idx_o <= '0;
      sd_count_o <= '0;
      sd_data_o <= '0;
      sd_cycle_o <= '0;
      cmd_taken_o <= '0;
      cmd_done_o <= '0;
      cmd_refused_o <= '0;
      cmd_answer_cycle_o <= '0;
      readback_count_o <= '0;
      readback_data_o <= '0;
      overrun_events_o <= '0;
      cfg_error_events_o <= '0;
      cmds_open <= '0;
    end else begin
      cycle_o <= cycle_o + 1;
      grant_valid_q <= slot_grant_valid;
      grant_taken_q <= grant_taken;
      if (offer_new) begin
        offer_cycle  <= cycle_o;
        offer_wr_idx <= wr_idx_o;
      end
      if (grant_taken) begin
        gr_count_o <= gr_count_o + 1;
        gr_data_o <= slot_grant;
        gr_cycle_o <= cycle_o;
        gr_offer_cycle_o <= offer_new ? cycle_o : offer_cycle;
        gr_wr_idx_o <= offer_new ? wr_idx_o : offer_wr_idx;
      end
      if (slot_granted) granted_pulses_o <= granted_pulses_o + 1;
      if (slot_done_valid) begin
        sd_count_o <= sd_count_o + 1;
        sd_data_o  <= slot_done;
        sd_cycle_o <= cycle_o;
      end
      if (host_cmd_valid_i && host_cmd_ready_o) cmd_taken_o <= cmd_taken_o + 1;
      if (host_cmd_done) cmd_done_o <= cmd_done_o + 1;
      if (host_cmd_refused) cmd_refused_o <= cmd_refused_o + 1;
      if (host_cmd_done || host_cmd_refused) cmd_answer_cycle_o <= cycle_o;
      if (readback_valid) begin
        readback_count_o <= readback_count_o + 1;
        readback_data_o  <= readback;
      end
      if (evt_overrun) overrun_events_o <= overrun_events_o + 1;
      if (evt_cfg_error) cfg_error_events_o <= cfg_error_events_o + 1;
      cmds_open <= cmds_open + 32'(host_cmd_valid_i && host_cmd_ready_o)
                   - 32'(host_cmd_done || host_cmd_refused);
      if (watchdog_cycles_i != 0 && cycle_o >= watchdog_cycles_i) begin
        $fatal(1, "%m: cycle watchdog: %0d cycles", cycle_o);
      end
    end
  end

  // ---- Protocol checks of the scheduler's outputs ------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(grant_valid_held, slot_grant_valid && !slot_grant_ready |=> slot_grant_valid, clk,
              rst_ni)
  `ACG_ASSERT(grant_stable, slot_grant_valid && !slot_grant_ready |=> $stable(slot_grant), clk,
              rst_ni)
  `ACG_ASSERT(ram_valid_held, ram_cmd_valid && !ram_cmd_ready |=> ram_cmd_valid, clk, rst_ni)
  `ACG_ASSERT(ram_stable, ram_cmd_valid && !ram_cmd_ready |=> $stable(ram_cmd), clk, rst_ni)
  `ACG_ASSERT(one_answer, !(host_cmd_done && host_cmd_refused), clk, rst_ni)
  `ACG_ASSERT(answer_after_command, host_cmd_done || host_cmd_refused |-> cmds_open != 0, clk,
              rst_ni)
  `ACG_ASSERT(readback_with_done, readback_valid |-> host_cmd_done, clk, rst_ni)
  `ACG_ASSERT(known_outputs, !$isunknown({host_cmd_ready_o, host_cmd_done, host_cmd_refused,
                                          ram_cmd_valid, slot_grant_valid, evt_overrun,
                                          evt_cfg_error}), clk, rst_ni)
`endif

endmodule
