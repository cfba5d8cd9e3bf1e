// Lane model of the scheduler harness: takes slot grants and answers each with one slot_done.
//
// Function: a slot processes one lane group per cycle from its start index. Each local channel
// has an epoch length in samples (lane_stub.hex, loaded on load_i; word k = local channel k,
// bits [23:0] epoch length, bit 24 = report a lane-detected configuration error at the first
// slot); epoch boundaries fall every epoch length samples from the start index of the
// channel's first grant. A slot ends at the first group the boundary cuts (next_idx = the
// boundary, epoch_closed), at a group the writer has lapped (SbufOverrun rule of the
// specification: next_idx = that group, overrun), or after max_groups groups. A group at or
// beyond the write index is an error of the scheduler ($error). gap_cycles_i idle cycles
// separate two slots. Index arithmetic is modulo 2^48, as the sample index wraps.
// Handshakes: the grant is valid/ready; ready while no slot waits behind the running one (the
// lane's prefetch of one slot); slot_done is a one-cycle pulse the cycle after the last group.
module acg_tb_lane_stub #(
  parameter acg_pkg::acg_cfg_t Cfg          = acg_pkg::AcgCfgDefault,
  parameter type               slot_grant_t = logic,
  parameter type               slot_done_t  = logic,
  parameter int unsigned       LaneIdx      = 0
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // reset, active low
  input logic load_i,  // load lane_stub.hex
  input logic [7:0] gap_cycles_i,  // idle cycles per slot
  input acg_pkg::sample_idx_t [Cfg.num_bands-1:0] wr_idx_i,  // band writers
  input logic [Cfg.num_channels/Cfg.num_lanes-1:0] chan_band_i,  // per channel
  // Slots
  input logic slot_grant_valid_i,
  output logic slot_grant_ready_o,
  input slot_grant_t slot_grant_i,
  output logic slot_done_valid_o,
  output slot_done_t slot_done_o,
  // Statistics
  output logic [31:0] busy_cycles_o,  // cycles with a slot
  output logic [31:0] slots_o,  // slots finished
  output logic [31:0] errors_o  // scheduler errors
);

  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes;
  localparam int unsigned L = Cfg.lane_samples;
  localparam int unsigned LaneBits = $clog2(Cfg.num_lanes);
  localparam int unsigned WindowSamples = acg_pkg::SbufWordSamples * Cfg.sbuf_words
                                          - acg_pkg::SbufGuardSamples;
  localparam longint unsigned Window = longint'(WindowSamples);
  localparam int unsigned LocalWidth = $clog2(NumLocal);

  typedef logic [LocalWidth-1:0] local_t;

  logic            [31:0] chan_cfg        [NumLocal];
  longint unsigned        epoch_base      [NumLocal];  // start index of the channel's first grant
  logic                   cfg_error_sent  [NumLocal];
  logic                   seen_first      [NumLocal];  // the channel has had a first grant

  // Slot in progress and the one waiting behind it.
  logic                   run_active;
  slot_grant_t            run;
  int unsigned            run_done_groups;
  longint unsigned        run_boundary;
  int unsigned            gap_left;
  logic                   wait_valid;
  slot_grant_t            wait_slot;

  always @(posedge clk_i) begin
    if (load_i) $readmemh("lane_stub.hex", chan_cfg);
  end

  function automatic local_t local_of(logic [$clog2(Cfg.num_channels)-1:0] chan);
    return local_t'(chan >> LaneBits);
  endfunction

  // a - b modulo 2^48 as a signed distance.
  function automatic longint dist48(longint unsigned a, longint unsigned b);
    acg_pkg::sample_idx_t d = acg_pkg::sample_idx_t'(a - b);
    return longint'(signed'(d));
  endfunction

  // First boundary after the slot start, modulo 2^48.
  function automatic longint unsigned boundary_after(logic [$clog2(Cfg.num_channels)-1:0] chan,
                                                     acg_pkg::sample_idx_t start_idx);
    local_t k = local_of(chan);
    longint unsigned len = longint'(chan_cfg[k][23:0]);
    longint unsigned since = longint'(acg_pkg::sample_idx_t'(longint'(start_idx) - epoch_base[k]));
    return longint'(acg_pkg::sample_idx_t'(epoch_base[k] + (since / len + 1) * len));
  endfunction

  task automatic reset_state();
    run_active = 1'b0;
    run = '0;
    run_done_groups = 0;
    run_boundary = 0;
    gap_left = 0;
    wait_valid = 1'b0;
    wait_slot = '0;
    for (int unsigned k = 0; k < NumLocal; k++) begin
      epoch_base[k] = 0;
      cfg_error_sent[k] = 1'b0;
      seen_first[k] = 1'b0;
    end
    slot_grant_ready_o <= 1'b0;
    slot_done_valid_o <= 1'b0;
    slot_done_o <= '0;
    busy_cycles_o <= '0;
    slots_o <= '0;
    errors_o <= '0;
  endtask

  task automatic finish(acg_pkg::sample_idx_t next_idx, logic closed, logic overrun,
                        logic cfg_error);
    slot_done_t d;
    d = '0;
    d.chan = run.chan;
    d.next_idx = next_idx;
    d.epoch_closed = closed;
    d.overrun = overrun;
    d.cfg_error = cfg_error;
    slot_done_o <= d;
    slot_done_valid_o <= 1'b1;
    slots_o <= slots_o + 1;
    run_active = 1'b0;
    gap_left   = int'(gap_cycles_i);
  endtask

  task automatic process_group();
    local_t k = local_of(run.chan);
    longint unsigned first = longint'(acg_pkg::sample_idx_t'(longint'(run.start_idx)
                                                             + longint'(run_done_groups) * L));
    longint unsigned wr = longint'(wr_idx_i[chan_band_i[k]]);
    longint lag = dist48(wr, first);  // samples written past the group's first sample
    busy_cycles_o <= busy_cycles_o + 1;
    if (chan_cfg[k][24] && !cfg_error_sent[k]) begin
      cfg_error_sent[k] = 1'b1;
      finish(run.start_idx, 1'b0, 1'b0, 1'b1);
    end else if (lag > longint'(Window)) begin
      finish(acg_pkg::sample_idx_t'(first), 1'b0, 1'b1, 1'b0);
    end else begin
      if (lag < longint'(L)) begin
        $error("%m: channel %0d reads group %0d at or beyond the write index %0d", run.chan, first,
               wr);
        errors_o <= errors_o + 1;
      end
      run_done_groups++;
      if (dist48(run_boundary, first) <= longint'(L)) begin
        finish(acg_pkg::sample_idx_t'(run_boundary), 1'b1, 1'b0, 1'b0);
      end else if (run_done_groups == int'(run.max_groups)) begin
        finish(acg_pkg::sample_idx_t'(first + longint'(L)), 1'b0, 1'b0, 1'b0);
      end
    end
  endtask

  task automatic clock_edge();
    slot_done_valid_o <= 1'b0;
    if (slot_grant_valid_i && slot_grant_ready_o) begin
      local_t k = local_of(slot_grant_i.chan);
      if (int'(slot_grant_i.chan) % Cfg.num_lanes != LaneIdx) begin
        $error("%m: grant of channel %0d on lane %0d", slot_grant_i.chan, LaneIdx);
        errors_o <= errors_o + 1;
      end
      if (slot_grant_i.max_groups == '0
          || int'(slot_grant_i.max_groups) > acg_pkg::SlotGroupsMax) begin
        $error("%m: grant of %0d groups", slot_grant_i.max_groups);
        errors_o <= errors_o + 1;
      end
      if (slot_grant_i.first) begin
        epoch_base[k] = longint'(slot_grant_i.start_idx);
        cfg_error_sent[k] = 1'b0;
      end
      wait_slot  = slot_grant_i;
      wait_valid = 1'b1;
    end
    if (gap_left != 0) begin
      gap_left--;
    end else begin
      if (!run_active && wait_valid) begin
        run = wait_slot;
        wait_valid = 1'b0;
        run_active = 1'b1;
        run_done_groups = 0;
        run_boundary = boundary_after(run.chan, run.start_idx);
        if (run.first) begin
          seen_first[local_of(run.chan)] = 1'b1;
        end else if (!seen_first[local_of(run.chan)]) begin
          $error("%m: channel %0d granted without a first grant", run.chan);
          errors_o <= errors_o + 1;
        end
      end
      if (run_active) process_group();
    end
    slot_grant_ready_o <= !wait_valid;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_state();
    else clock_edge();
  end

endmodule
