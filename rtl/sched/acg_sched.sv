// Channel scheduler of one correlator lane: run state, read pointers and EDF slot grants.
//
// Function: keeps in flops, for each local channel k (global channel k*num_lanes + LaneIdx),
// its run state, next read index, band and whether a slot is in flight; executes channel
// commands (acg_sched_cmd; host or acquisition handover, through acg_sched_cmd_arb at the top,
// a handover refused for a channel out of ho_pool_i); grants lane slots by weighted slack
// (acg_sched_edf, earliest deadline first), one slot in flight per channel, one grant queued.
// A slot end updates the read index and turns an overrun or a lane-detected configuration
// error into the channel state and an event; a stop or restart of a channel's band stops it in
// ChanOverrun with the event (at once, or at the end of its slot in flight). A loop_closed
// channel does not start epoch e+2 before the update from epoch e is stored, unless its slack
// is below a slot.
// Latency: a channel made eligible by an input event is offered on slot_grant_valid_o at the
// earliest EDF latency + 2 cycles after it (9 cycles for 64 local channels on two bands, 6 for
// 8 on one); a decision mixing a recent grant with a recent slot end is dropped, so the next
// grant may come up to EDF latency + 1 cycles later (8; 5); doc/units/sched.rst shows that
// slots of at least SlotGroupsMin groups always find the next grant ready.
// Handshakes: host_cmd, ram_cmd and slot_grant are valid/ready; slot_done, ram_rdback and
// loop_upd (an update the lane stored) are one-cycle pulses with no back-pressure.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type host_cmd_t = logic,  // register file -> scheduler
  parameter type readback_t = logic,  // READ result
  parameter type chan_ram_cmd_t = logic,  // scheduler -> channel RAM
  parameter type chan_rdback_t = logic,  // channel RAM -> scheduler
  parameter type slot_grant_t = logic,  // scheduler -> lane
  parameter type slot_done_t = logic,  // lane -> scheduler
  parameter type band_status_t = logic,  // sample buffer -> readers
  parameter type loop_upd_t = logic,  // loop engine -> channel RAM
  parameter int unsigned LaneIdx = 0,  // lane served
  parameter int unsigned TreeLevelsPerStage = 2,  // EDF comparator levels per cycle
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumBands = Cfg.num_bands
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Host channel commands (register file)
  input logic host_cmd_valid_i,  // command offered
  output logic host_cmd_ready_o,  // command taken
  input host_cmd_t host_cmd_i,  // command and staging
  output logic host_cmd_done_o,  // pulse: completed
  output logic host_cmd_refused_o,  // pulse: refused
  output logic readback_valid_o,  // pulse: READ result
  output readback_t readback_o,  // READ result
  // Channel state RAM command port (lane)
  output logic ram_cmd_valid_o,  // RAM command offered
  input logic ram_cmd_ready_i,  // RAM takes it
  output chan_ram_cmd_t ram_cmd_o,  // RAM command
  input logic ram_rdback_valid_i,  // pulse: READ answer
  input chan_rdback_t ram_rdback_i,  // context summary
  // Slots (lane)
  output logic slot_grant_valid_o,  // grant offered
  input logic slot_grant_ready_i,  // lane takes it
  output slot_grant_t slot_grant_o,  // channel, start, length
  input logic slot_done_valid_i,  // pulse: a slot ended
  input slot_done_t slot_done_i,  // where and why
  output logic slot_granted_o,  // pulse: grant taken
  // Loop updates accepted by the lane's channel RAM (observed)
  input logic loop_upd_valid_i,  // pulse: update stored
  input loop_upd_t loop_upd_i,  // channel, target epoch
  // Bands (sample buffers and front end)
  input band_status_t [NumBands-1:0] band_status_i,  // running, write index
  input logic [NumBands-1:0][5:0] band_decim_i,  // decimation factor D
  // Memory codes (register file)
  input logic [Cfg.mcode_slots-1:0] mcode_loaded_i,  // slot written since reset
  // Handover pool (acquisition)
  input logic [NumLocal-1:0] ho_pool_i,  // local channel may be handed over
  // Status and events (register file)
  output acg_pkg::chan_state_e [NumLocal-1:0] chan_state_o,  // per local channel
  output logic evt_overrun_o,  // pulse: overrun
  output logic evt_cfg_error_o  // pulse: config error
);

  import acg_pkg::*;

  localparam int unsigned LocalIdxWidth = $clog2(NumLocal);
  localparam int unsigned ChanIdxWidth = $clog2(Cfg.num_channels);
  localparam int unsigned LaneBits = $clog2(Cfg.num_lanes);
  localparam int unsigned GenWidth = 2;
  localparam int unsigned LateWidth = 32;

  // Loop gate: the low bits of an epoch index tell the epochs a channel can be waiting for.
  localparam int unsigned EpochLsbWidth = 3;

  // Cycles from the per-channel state registers to the EDF decision (acg_sched_edf checks it).
  localparam int unsigned EdfLatency = 2 + ($clog2(
    NumLocal
  ) + TreeLevelsPerStage - 1) / TreeLevelsPerStage + ((NumBands > 1) ? 2 : 0);
  localparam int unsigned AgeWidth = $clog2(EdfLatency + 1);

  typedef logic [LocalIdxWidth-1:0] local_idx_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [EpochLsbWidth-1:0] epoch_lsb_t;

  // ---- Band inputs, registered once for all channels ----------------------------------------
  logic        [       NumBands-1:0]                band_run_q;
  sample_idx_t [       NumBands-1:0]                band_wr_idx_q;
  logic        [       NumBands-1:0][          5:0] band_decim_q;
  logic        [       NumBands-1:0]                band_prev_q;  // band_run_q one cycle later
  logic        [       NumBands-1:0]                band_stop;  // band_run_q has fallen
  logic        [       NumBands-1:0]                band_start;  // band_run_q has risen

  // ---- Per-channel state (flops in gen_chan) -------------------------------------------------
  chan_state_e [       NumLocal-1:0]                chan_state;
  logic        [       NumLocal-1:0]                chan_in_flight;
  logic        [       NumLocal-1:0]                chan_elig;
  logic        [       NumLocal-1:0]                chan_gate;
  logic        [       NumLocal-1:0]                chan_band;
  sample_idx_t [       NumLocal-1:0]                chan_next_idx;
  gen_t        [       NumLocal-1:0]                chan_gen;
  logic        [       NumLocal-1:0][LateWidth-1:0] chan_late_count;
  logic        [       NumLocal-1:0]                chan_lost_evt;  // stopped by its band

  // ---- Events decoded per channel ------------------------------------------------------------
  local_idx_t                                       done_idx;
  logic        [       NumLocal-1:0]                done_hit;
  logic        [       NumLocal-1:0]                grant_hit;
  logic        [       NumLocal-1:0]                eff_hit;

  // ---- Loop gate -----------------------------------------------------------------------------
  local_idx_t                                       upd_idx;
  logic        [       NumLocal-1:0]                upd_hit;
  logic        [       NumLocal-1:0]                chan_late;  // update for this epoch missing
  logic                                             unused_upd;

  // ---- Command engine ------------------------------------------------------------------------
  logic                                             eff_start;
  logic                                             eff_stop;
  logic                                             eff_stop_pend;
  logic                                             eff_cfg_error;
  local_idx_t                                       eff_idx;
  sample_idx_t                                      eff_start_idx;
  logic                                             eff_band;
  logic                                             eff_loop_closed;
  logic                                             block_grant;

  // ---- EDF decision and grant ----------------------------------------------------------------
  logic                                             cand_valid;
  local_idx_t                                       cand_idx;
  logic        [SlotGroupsWidth-1:0]                cand_groups;
  gen_t                                             cand_gen;
  logic                                             cand_ok;
  logic                                             cand_mixed;  // decision may be inconsistent
  logic                                             add_evt;  // a channel may become eligible
  logic        [       NumBands-1:0]                band_rise;
  logic        [       AgeWidth-1:0]                add_age_d;  // cycles since add_evt took effect
  logic        [       AgeWidth-1:0]                add_age_q;
  logic        [       AgeWidth-1:0]                grant_age_d;  // cycles since a grant load
  logic        [       AgeWidth-1:0]                grant_age_q;
  logic                                             grant_load;
  logic                                             grant_valid_d;
  logic                                             grant_valid_q;
  slot_grant_t                                      grant_d;
  slot_grant_t                                      grant_q;
  logic                                             granted_q;
  logic                                             evt_overrun_d;
  logic                                             evt_overrun_q;
  logic                                             evt_cfg_error_d;
  logic                                             evt_cfg_error_q;

  for (genvar band = 0; band < NumBands; band++) begin : gen_band
    `ACG_FF(band_run_q[band], band_status_i[band].running, 1'b0, clk_i, rst_ni)
    `ACG_FF(band_wr_idx_q[band], band_status_i[band].wr_idx, '0, clk_i, rst_ni)
    `ACG_FF(band_decim_q[band], band_decim_i[band], '0, clk_i, rst_ni)
    `ACG_FF(band_prev_q[band], band_run_q[band], 1'b0, clk_i, rst_ni)
  end

  // Band stops and starts, one cycle after band_run_q moves (no grant can follow a stop: the
  // eligibility already reads the stopped band_run_q).
  always_comb begin : band_edges
    band_stop  = band_prev_q & ~band_run_q;
    band_start = ~band_prev_q & band_run_q;
  end

  // Channel c runs on lane c mod num_lanes at local index c / num_lanes.
  assign done_idx = local_idx_t'(slot_done_i.chan >> LaneBits);

  always_comb begin : event_decode
    done_hit  = '0;
    grant_hit = '0;
    eff_hit   = '0;
    done_hit[done_idx]  = slot_done_valid_i;
    grant_hit[cand_idx] = grant_load;
    eff_hit[eff_idx]    = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Per-channel run state, read pointer and generation
  // ---------------------------------------------------------------------------------------------
  for (genvar chan = 0; chan < NumLocal; chan++) begin : gen_chan
    chan_state_e state_d;
    chan_state_e state_q;
    logic        in_flight_d;
    logic        in_flight_q;
    logic        stop_pend_d;  // STOP received while a slot was in flight
    logic        stop_pend_q;
    sample_idx_t next_idx_d;
    sample_idx_t next_idx_q;
    logic        band_d;
    logic        band_q;
    gen_t        gen_d;
    gen_t        gen_q;
    logic        band_running;
    logic        band_stopped;  // this channel's band stops in this cycle
    logic        band_started;  // this channel's band starts in this cycle
    logic        stream_lost;  // the channel's sample stream ends or is replaced
    logic        lost_busy;  // ... while a slot is in flight or being granted
    logic        lost_pend_d;  // the slot in flight ends the channel with an overrun
    logic        lost_pend_q;
    logic        lost_stop;  // the channel stops on its lost stream in this cycle

    // Band stop or restart: a channel that has read the band's stream (Running), or was
    // started on it (Starting when the band stops), must never continue on another stream
    // (wr_idx restarts at 0 at a band start). It stops in ChanOverrun with the overrun event:
    // at once without a slot in flight, else at that slot's end (lost_pend). A channel started
    // while its band is stopped stays Starting and begins on the next run.
    always_comb begin : stream_check
      stream_lost = (band_stopped && (state_q inside {ChanStarting, ChanRunning}))
                 || (band_started && (state_q == ChanRunning));
      lost_busy = in_flight_q || grant_hit[chan];
      lost_pend_d = lost_pend_q;
      if (stream_lost && lost_busy) begin
        lost_pend_d = 1'b1;
      end
      if (done_hit[chan] || (eff_hit[chan] && eff_start)) begin
        lost_pend_d = 1'b0;
      end
    end

    // Order: a grant needs no slot in flight and a slot end needs one, so the two never meet;
    // the command engine acts on a channel only in cycles without its slot end (STOP) or on a
    // channel with no slot in flight (START, configuration error), after the stream check.
    always_comb begin : run_state
      state_d     = state_q;
      in_flight_d = in_flight_q;
      stop_pend_d = stop_pend_q;
      lost_stop   = 1'b0;
      if (grant_hit[chan]) begin
        in_flight_d = 1'b1;
        if (state_q == ChanStarting) begin
          state_d = ChanRunning;
        end
      end
      if (stream_lost && !lost_busy) begin
        state_d   = ChanOverrun;
        lost_stop = 1'b1;
      end
      if (done_hit[chan]) begin
        in_flight_d = 1'b0;
        if (stop_pend_q) begin
          state_d     = ChanIdle;
          stop_pend_d = 1'b0;
        end else if (slot_done_i.cfg_error) begin
          state_d = ChanCfgError;
        end else if (slot_done_i.overrun || lost_pend_q || stream_lost) begin
          state_d   = ChanOverrun;
          lost_stop = lost_pend_q || stream_lost;
        end
      end
      if (eff_hit[chan]) begin
        if (eff_stop || eff_stop_pend) begin
          state_d     = eff_stop ? ChanIdle : state_q;
          stop_pend_d = eff_stop_pend;
        end else if (eff_cfg_error) begin
          state_d = ChanCfgError;
        end else if (eff_start) begin
          state_d = ChanStarting;
        end
      end
    end

    always_comb begin : read_pointer
      next_idx_d = next_idx_q;
      band_d     = band_q;
      if (done_hit[chan]) begin
        next_idx_d = slot_done_i.next_idx;
      end
      if (eff_hit[chan] && eff_start) begin
        next_idx_d = eff_start_idx;
        band_d     = eff_band;
      end
    end

    // Every event that makes an EDF decision in the pipeline stale for this channel (a grant,
    // a START) changes the generation; the grant stage drops decisions of an older generation.
    always_comb begin : generation
      gen_d = gen_q;
      if (grant_hit[chan] || (eff_hit[chan] && eff_start)) begin
        gen_d = gen_q + 1'b1;
      end
    end

    `ACG_FF(state_q, state_d, ChanIdle, clk_i, rst_ni)
    `ACG_FF(in_flight_q, in_flight_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(stop_pend_q, stop_pend_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(next_idx_q, next_idx_d, '0, clk_i, rst_ni)
    `ACG_FF(band_q, band_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(gen_q, gen_d, '0, clk_i, rst_ni)
    `ACG_FF(lost_pend_q, lost_pend_d, 1'b0, clk_i, rst_ni)

    if (NumBands > 1) begin : gen_band_run
      assign band_running = band_run_q[band_q];
      assign band_stopped = band_stop[band_q];
      assign band_started = band_start[band_q];
    end else begin : gen_band_run_fixed
      assign band_running = band_run_q[0];
      assign band_stopped = band_stop[0];
      assign band_started = band_start[0];
    end

    // The event is raised only if the channel does end in ChanOverrun (a STOP in the same
    // cycle wins).
    assign chan_lost_evt[chan] = lost_stop && (state_d == ChanOverrun);

    assign chan_state[chan] = state_q;
    assign chan_in_flight[chan] = in_flight_q;
    assign chan_band[chan] = band_q;
    assign chan_next_idx[chan] = next_idx_q;
    assign chan_gen[chan] = gen_q;
    assign chan_elig[chan]      = ((state_q == ChanStarting) || (state_q == ChanRunning))
                               && !in_flight_q && !stop_pend_q && band_running;
  end

  // ---------------------------------------------------------------------------------------------
  // Loop gate of the timing contract
  // ---------------------------------------------------------------------------------------------
  // Only the channel and the low bits of the target epoch matter to the gate (the lane reports
  // only updates of the channel's current run as stored).
  assign unused_upd = (^loop_upd_i.target_epoch[EpochIdxWidth-1:EpochLsbWidth])
                    ^ (^loop_upd_i.code_rate) ^ (^loop_upd_i.carr_rate) ^ (^loop_upd_i.gen);
  assign upd_idx = local_idx_t'(loop_upd_i.chan >> LaneBits);

  always_comb begin : update_decode
    upd_hit          = '0;
    upd_hit[upd_idx] = loop_upd_valid_i;
  end

  for (genvar chan = 0; chan < NumLocal; chan++) begin : gen_chan_gate
    // epoch_q: low bits of the index of the epoch the next slot works in; at_bnd_q: the next
    // slot opens that epoch; have_cur_q / have_next_q: the update for boundary epoch_q /
    // epoch_q + 1 has been stored (or none is needed: epochs 0 and 1).
    logic                       loop_closed_d;
    logic                       loop_closed_q;
    logic                       at_bnd_d;
    logic                       at_bnd_q;
    logic                       have_cur_d;
    logic                       have_cur_q;
    logic                       have_next_d;
    logic                       have_next_q;
    epoch_lsb_t                 epoch_d;
    epoch_lsb_t                 epoch_q;
    epoch_lsb_t                 target;
    logic       [LateWidth-1:0] late_count_d;
    logic       [LateWidth-1:0] late_count_q;

    assign target = loop_upd_i.target_epoch[EpochLsbWidth-1:0];

    // Order within a cycle: START, then the slot end, then the update against the new epoch,
    // so an update that lands with the boundary of the epoch before it is not lost.
    always_comb begin : gate_state
      loop_closed_d = loop_closed_q;
      at_bnd_d      = at_bnd_q;
      have_cur_d    = have_cur_q;
      have_next_d   = have_next_q;
      epoch_d       = epoch_q;
      if (eff_hit[chan] && eff_start) begin
        loop_closed_d = eff_loop_closed;
        at_bnd_d      = 1'b1;
        have_cur_d    = 1'b1;
        have_next_d   = 1'b1;
        epoch_d       = '0;
      end
      if (done_hit[chan]) begin
        at_bnd_d = slot_done_i.epoch_closed;
        if (slot_done_i.epoch_closed) begin
          epoch_d     = epoch_q + 1'b1;
          have_cur_d  = have_next_q;
          have_next_d = 1'b0;
        end
      end
      if (upd_hit[chan]) begin
        if (target == epoch_d) begin
          have_cur_d = 1'b1;
        end else if (target == epoch_d + 1'b1) begin
          have_next_d = 1'b1;
        end
      end
    end

    // A grant that opens an epoch whose update is missing is a late update.
    always_comb begin : late_counter
      late_count_d = late_count_q;
      if (eff_hit[chan] && eff_start) begin
        late_count_d = '0;
      end else if (grant_hit[chan] && chan_late[chan] && !(&late_count_q)) begin
        late_count_d = late_count_q + 1'b1;
      end
    end

    `ACG_FF(loop_closed_q, loop_closed_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(at_bnd_q, at_bnd_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(have_cur_q, have_cur_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(have_next_q, have_next_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(epoch_q, epoch_d, '0, clk_i, rst_ni)
    `ACG_FF(late_count_q, late_count_d, '0, clk_i, rst_ni)

    assign chan_late[chan]       = loop_closed_q && at_bnd_q && !have_cur_q;
    assign chan_gate[chan]       = !chan_late[chan];
    assign chan_late_count[chan] = late_count_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Host command engine
  // ---------------------------------------------------------------------------------------------
  acg_sched_cmd #(
    .Cfg           (Cfg),
    .host_cmd_t    (host_cmd_t),
    .readback_t    (readback_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .LaneIdx       (LaneIdx)
  ) u_cmd (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .host_cmd_valid_i  (host_cmd_valid_i),
    .host_cmd_ready_o  (host_cmd_ready_o),
    .host_cmd_i        (host_cmd_i),
    .host_cmd_done_o   (host_cmd_done_o),
    .host_cmd_refused_o(host_cmd_refused_o),
    .readback_valid_o  (readback_valid_o),
    .readback_o        (readback_o),
    .ram_cmd_valid_o   (ram_cmd_valid_o),
    .ram_cmd_ready_i   (ram_cmd_ready_i),
    .ram_cmd_o         (ram_cmd_o),
    .ram_rdback_valid_i(ram_rdback_valid_i),
    .ram_rdback_i      (ram_rdback_i),
    .chan_state_i      (chan_state),
    .chan_in_flight_i  (chan_in_flight),
    .chan_next_idx_i   (chan_next_idx),
    .chan_late_count_i (chan_late_count),
    .mcode_loaded_i    (mcode_loaded_i),
    .ho_pool_i         (ho_pool_i),
    .slot_done_valid_i (slot_done_valid_i),
    .slot_done_idx_i   (done_idx),
    .eff_start_o       (eff_start),
    .eff_stop_o        (eff_stop),
    .eff_stop_pend_o   (eff_stop_pend),
    .eff_cfg_error_o   (eff_cfg_error),
    .eff_idx_o         (eff_idx),
    .eff_start_idx_o   (eff_start_idx),
    .eff_band_o        (eff_band),
    .eff_loop_closed_o (eff_loop_closed),
    .block_grant_o     (block_grant)
  );

  // ---------------------------------------------------------------------------------------------
  // Earliest-deadline-first decision
  // ---------------------------------------------------------------------------------------------
  acg_sched_edf #(
    .Cfg               (Cfg),
    .GenWidth          (GenWidth),
    .TreeLevelsPerStage(TreeLevelsPerStage),
    .Latency           (EdfLatency)
  ) u_edf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .chan_elig_i    (chan_elig),
    .chan_gate_i    (chan_gate),
    .chan_band_i    (chan_band),
    .chan_next_idx_i(chan_next_idx),
    .chan_gen_i     (chan_gen),
    .band_wr_idx_i  (band_wr_idx_q),
    .band_decim_i   (band_decim_q),
    .cand_valid_o   (cand_valid),
    .cand_idx_o     (cand_idx),
    .cand_groups_o  (cand_groups),
    .cand_gen_o     (cand_gen)
  );

  // ---------------------------------------------------------------------------------------------
  // Grant register: the queued grant, offered until the lane takes it
  // ---------------------------------------------------------------------------------------------
  // The decision is several cycles old: grant it only if the channel is still eligible and no
  // grant or START has touched it since (same generation). Its read index is then unchanged
  // and the band's write index has only grown, so max_groups is still fully written.
  //
  // The tree inputs drop a channel granted since the decision's snapshot at once, while a
  // channel made eligible since then (slot end, START, loop update, band start) joins only
  // after the whole latency. A decision taken while both have happened since its snapshot may
  // name a channel that was the earliest deadline in no single cycle; it is dropped, and the
  // next grant waits at most EdfLatency cycles for a consistent decision.
  always_comb begin : decision_age
    band_rise = '0;
    for (int unsigned b = 0; b < NumBands; b++) begin
      band_rise[b] = band_status_i[b].running && !band_run_q[b];
    end
    add_evt     = slot_done_valid_i || eff_start || loop_upd_valid_i || (|band_rise);
    add_age_d   = add_evt ? '0 : add_age_q + AgeWidth'(add_age_q < AgeWidth'(EdfLatency));
    grant_age_d = grant_load ? '0 : grant_age_q + AgeWidth'(grant_age_q < AgeWidth'(EdfLatency));
    cand_mixed  = (add_age_q < AgeWidth'(EdfLatency)) && (grant_age_q < AgeWidth'(EdfLatency));
  end

  `ACG_FF(add_age_q, add_age_d, AgeWidth'(EdfLatency), clk_i, rst_ni)
  `ACG_FF(grant_age_q, grant_age_d, AgeWidth'(EdfLatency), clk_i, rst_ni)

  always_comb begin : grant_stage
    cand_ok = cand_valid && chan_elig[cand_idx] && (chan_gen[cand_idx] == cand_gen) && !cand_mixed;
    grant_load = cand_ok && (!grant_valid_q || slot_grant_ready_i) && !block_grant;
    grant_valid_d = grant_load || (grant_valid_q && !slot_grant_ready_i);
    grant_d.chan = (ChanIdxWidth'(cand_idx) << LaneBits) | ChanIdxWidth'(LaneIdx);
    grant_d.first = (chan_state[cand_idx] == ChanStarting);
    grant_d.start_idx = chan_next_idx[cand_idx];
    grant_d.max_groups = cand_groups;
  end

  `ACG_FF(grant_valid_q, grant_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(grant_q, grant_d, grant_load, clk_i)
  `ACG_FF(granted_q, grant_valid_q && slot_grant_ready_i, 1'b0, clk_i, rst_ni)

  assign slot_grant_valid_o = grant_valid_q;
  assign slot_grant_o       = grant_q;
  assign slot_granted_o     = granted_q;

  // ---------------------------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------------------------
  always_comb begin : events
    evt_overrun_d   = (slot_done_valid_i && slot_done_i.overrun) || (|chan_lost_evt);
    evt_cfg_error_d = (slot_done_valid_i && slot_done_i.cfg_error) || eff_cfg_error;
  end

  `ACG_FF(evt_overrun_q, evt_overrun_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(evt_cfg_error_q, evt_cfg_error_d, 1'b0, clk_i, rst_ni)

  assign evt_overrun_o   = evt_overrun_q;
  assign evt_cfg_error_o = evt_cfg_error_q;
  assign chan_state_o    = chan_state;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane, LaneIdx < Cfg.num_lanes)
  `ACG_ASSERT_INIT(check_local_channels, (NumLocal >= 2) && ((NumLocal & (NumLocal - 1)) == 0))
  `ACG_ASSERT_INIT(check_lanes_pow2, (Cfg.num_lanes & (Cfg.num_lanes - 1)) == 0)
  `ACG_ASSERT_INIT(check_grant_width, $bits(slot_grant_t)
                   == ChanIdxWidth + 1 + SampleIdxWidth + SlotGroupsWidth)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(slot_done_valid_known, !$isunknown(slot_done_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(grant_ready_known, !$isunknown(slot_grant_ready_i), clk_i, rst_ni)
  `ACG_ASSERT(loop_upd_valid_known, !$isunknown(loop_upd_valid_i), clk_i, rst_ni)
  // Grant handshake: valid and payload hold until the lane takes the grant.
  `ACG_ASSERT(grant_valid_held, slot_grant_valid_o && !slot_grant_ready_i |=> slot_grant_valid_o,
              clk_i, rst_ni)
  `ACG_ASSERT(grant_data_stable,
              slot_grant_valid_o && !slot_grant_ready_i |=> $stable(slot_grant_o), clk_i, rst_ni)
  logic grant_groups_ok;

  assign grant_groups_ok = (slot_grant_o.max_groups >= SlotGroupsWidth'(SlotGroupsMin))
                        && (slot_grant_o.max_groups <= SlotGroupsWidth'(SlotGroupsMax));

  `ACG_ASSERT(grant_groups_range, slot_grant_valid_o |-> grant_groups_ok, clk_i, rst_ni)
  // One slot in flight per channel: a grant goes to a channel with none, a slot end comes
  // from a channel with one, on this lane.
  `ACG_ASSERT(grant_not_in_flight, grant_load |-> !chan_in_flight[cand_idx], clk_i, rst_ni)
  `ACG_ASSUME(done_in_flight, slot_done_valid_i |-> chan_in_flight[done_idx], clk_i, rst_ni)
  if (Cfg.num_lanes > 1) begin : gen_check_lane
    `ACG_ASSUME(done_lane,
                slot_done_valid_i |-> (32'(slot_done_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx,
                clk_i, rst_ni)
    `ACG_ASSUME(loop_upd_lane,
                loop_upd_valid_i |-> (32'(loop_upd_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx, clk_i,
                rst_ni)
  end
  // Time tags are monotonic: a slot never moves the read index backwards.
  `ACG_ASSUME(done_index_forward,
              slot_done_valid_i |-> slot_done_i.next_idx >= chan_next_idx[done_idx], clk_i, rst_ni)
  // The per-channel event vectors select at most one channel.
  `ACG_ASSERT(grant_hit_onehot, $onehot0(grant_hit), clk_i, rst_ni)
  `ACG_ASSERT(done_hit_onehot, $onehot0(done_hit), clk_i, rst_ni)
  // The command engine acts on a channel only where no grant or slot end can meet it.
  `ACG_ASSERT(effect_no_grant, (eff_stop || eff_stop_pend) |-> !grant_load, clk_i, rst_ni)
  `ACG_ASSERT(effect_no_done, (eff_stop || eff_stop_pend) |-> !done_hit[eff_idx], clk_i, rst_ni)
  `ACG_ASSERT(start_not_in_flight, (eff_start || eff_cfg_error) |-> !chan_in_flight[eff_idx],
              clk_i, rst_ni)
  for (genvar chan = 0; chan < NumLocal; chan++) begin : gen_check_chan
    `ACG_ASSERT(
      state_legal,
      chan_state[chan] inside {ChanIdle, ChanStarting, ChanRunning, ChanOverrun, ChanCfgError},
      clk_i, rst_ni)
    // A slot is in flight only for a channel that runs (or is stopping at its slot end).
    `ACG_ASSERT(in_flight_running,
                chan_in_flight[chan] |-> chan_state[chan] inside {ChanRunning, ChanStarting}, clk_i,
                rst_ni)
    // A channel whose band stopped or restarted never takes another grant on that stream: it
    // is in ChanOverrun at once, or its slot in flight is marked to end it.
    `ACG_ASSERT(lost_pend_in_flight, gen_chan[chan].lost_pend_q |-> chan_in_flight[chan], clk_i,
                rst_ni)
    `ACG_ASSERT(lost_no_grant, gen_chan[chan].lost_pend_q |-> !grant_hit[chan], clk_i, rst_ni)
    `ACG_ASSERT(lost_stops,
                gen_chan[chan].stream_lost && !gen_chan[chan].lost_busy
                && !(eff_hit[chan] && (eff_start || eff_stop || eff_stop_pend || eff_cfg_error))
                |=> chan_state[chan] == ChanOverrun,
                clk_i, rst_ni)
  end
  `ACG_COVER(cover_grant_queued, slot_grant_valid_o && !slot_grant_ready_i, clk_i, rst_ni)
  `ACG_COVER(cover_back_to_back, granted_q && grant_load, clk_i, rst_ni)
`endif

endmodule
