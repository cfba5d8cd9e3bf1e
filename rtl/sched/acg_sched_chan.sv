// Per-channel control state of one lane's scheduler: run state, slot in flight, loop gate and
// the EDF key with its flags, for NumLocal local channels.
//
// Function: one generate block per local channel keeps, in reset flops, the run state and the
// flags the selection needs (doc/units/sched.rst, "Per-channel state"); the datapath state
// (read index, epoch length, late count) is in acg_sched's RAMs. Every input event names its
// channel through a one-hot vector. A channel takes part in the selection (elig_o) when it runs,
// has no slot in flight or stop pending, its band runs, its key is valid and not being
// recomputed, and it is not held by drain_i at an epoch boundary; pick_o also excludes the
// channel whose grant is being checked.
// Order within a cycle: a grant (needs no slot in flight) and a slot end (needs one) never
// meet; the band stop or restart check comes first, then the slot end, then the command
// engine's effect, which acts only where neither a grant nor a slot end of the channel can be.
// Latency: every output is a flop or one gate from flops; an input event shows in the next
// cycle. Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_chan #(
  parameter  acg_pkg::acg_cfg_t Cfg           = acg_pkg::AcgCfgDefault,
  parameter  int unsigned       KeyWidth      = 16,
  parameter  int unsigned       EpochLsbWidth = 3,
  localparam int unsigned       NumLocal      = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned       NumBands      = Cfg.num_bands
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Bands (registered in acg_sched)
  input logic [NumBands-1:0] band_run_i,  // running
  input logic [NumBands-1:0] band_stop_i,  // stop seen
  input logic [NumBands-1:0] band_start_i,  // start seen
  // Power control
  input logic drain_i,  // hold at bnd
  input logic park_stop_i,  // quiesce stop
  // Slot end: arrival (state) and write-back one cycle later (in flight, re-key)
  input logic [NumLocal-1:0] done_hit_i,  // slot end
  input logic done_closed_i,  // epoch closed
  input logic done_overrun_i,  // overrun
  input logic done_cfg_error_i,  // lane refused
  input logic [NumLocal-1:0] wb_hit_i,  // write-back
  // Grant check
  input logic [NumLocal-1:0] check_hit_i,  // being checked
  input logic [NumLocal-1:0] grant_hit_i,  // grant loaded
  input logic [NumLocal-1:0] late_hit_i,  // late grant
  input logic [NumLocal-1:0] recheck_hit_i,  // not ready
  // Key pipeline and ageing sweep
  input logic [NumLocal-1:0] pick_hit_i,  // keying starts
  input logic [NumLocal-1:0] key_wr_hit_i,  // key written
  input logic [KeyWidth-1:0] key_wr_i,  // its value
  input logic [NumLocal-1:0] sweep_hit_i,  // key aged
  input logic [KeyWidth-1:0] sweep_key_i,  // its new value
  input logic [NumLocal-1:0] start_wb_hit_i,  // START written
  // Command engine effects on channel eff_hit_i
  input logic [NumLocal-1:0] eff_hit_i,  // the channel
  input logic eff_start_i,  // START
  input logic eff_stop_i,  // STOP now
  input logic eff_stop_pend_i,  // STOP at end
  input logic eff_cfg_error_i,  // illegal cfg
  input logic eff_band_i,  // START band
  input logic eff_loop_closed_i,  // START gate
  // Loop updates stored by the lane
  input logic [NumLocal-1:0] upd_hit_i,  // update
  input logic [EpochLsbWidth-1:0] upd_target_i,  // epoch bits
  // State
  output acg_pkg::chan_state_e [NumLocal-1:0] state_o,  // run state
  output logic [NumLocal-1:0] in_flight_o,  // slot out
  output logic [NumLocal-1:0] band_o,  // band read
  output logic [NumLocal-1:0] gate_closed_o,  // update late
  output logic [NumLocal-1:0] parked_o,  // at bnd
  output logic [NumLocal-1:0] late_valid_o,  // count valid
  output logic [NumLocal-1:0][KeyWidth-1:0] key_o,  // EDF key
  output logic [NumLocal-1:0] key_valid_o,  // key valid
  output logic [NumLocal-1:0] rekey_o,  // re-key wanted
  output logic [NumLocal-1:0] keying_o,  // being keyed
  output logic [NumLocal-1:0] elig_o,  // takes part
  output logic [NumLocal-1:0] pick_o,  // ... unchecked
  output logic [NumLocal-1:0] lost_evt_o  // overrun event
);

  import acg_pkg::*;

  typedef logic [EpochLsbWidth-1:0] epoch_lsb_t;
  typedef logic [KeyWidth-1:0] key_t;

  for (genvar chan = 0; chan < NumLocal; chan++) begin : gen_chan
    chan_state_e state_d;
    chan_state_e state_q;
    logic        in_flight_d;
    logic        in_flight_q;
    logic        stop_pend_d;  // STOP or quiesce stop met a slot in flight
    logic        stop_pend_q;
    logic        stop_quiesce_d;  // ... and it was the quiesce stop
    logic        stop_quiesce_q;
    logic        lost_pend_d;  // the slot in flight ends the channel with an overrun
    logic        lost_pend_q;
    logic        band_d;
    logic        band_q;
    logic        band_running;
    logic        band_stopped;  // this channel's band stops in this cycle
    logic        band_started;  // this channel's band starts in this cycle
    logic        runs;  // ChanStarting or ChanRunning
    logic        stream_lost;  // the channel's sample stream ends or is replaced
    logic        lost_busy;  // ... while a slot is in flight or being granted
    logic        lost_stop;  // the channel stops on its lost stream in this cycle
    logic        quiesce_now;  // park_stop_i applies to this channel
    logic        effect;  // the command engine acts on this channel
    // Loop gate
    logic        loop_closed_d;
    logic        loop_closed_q;
    logic        at_bnd_d;
    logic        at_bnd_q;
    logic        have_cur_d;
    logic        have_cur_q;
    logic        have_next_d;
    logic        have_next_q;
    epoch_lsb_t  epoch_d;
    epoch_lsb_t  epoch_q;
    logic        gate_closed_d;
    // Key and flags
    key_t        key_d;
    key_t        key_q;
    logic        key_load;
    logic        key_valid_d;
    logic        key_valid_q;
    logic        rekey_d;
    logic        rekey_q;
    logic        keying_d;
    logic        keying_q;
    logic        late_valid_d;
    logic        late_valid_q;

    if (NumBands > 1) begin : gen_band_sel
      assign band_running = band_run_i[band_q];
      assign band_stopped = band_stop_i[band_q];
      assign band_started = band_start_i[band_q];
    end else begin : gen_band_fixed
      assign band_running = band_run_i[0];
      assign band_stopped = band_stop_i[0];
      assign band_started = band_start_i[0];
    end

    assign runs   = (state_q == ChanStarting) || (state_q == ChanRunning);
    assign effect = eff_hit_i[chan];

    // Band stop or restart: a channel that has read the band's stream (Running), or was
    // started on it (Starting when the band stops), never continues on another stream.
    always_comb begin : stream_check
      stream_lost = (band_stopped && runs) || (band_started && (state_q == ChanRunning));
      lost_busy   = in_flight_q || grant_hit_i[chan];
      quiesce_now = park_stop_i && runs;
      lost_pend_d = lost_pend_q;
      if (stream_lost && lost_busy) begin
        lost_pend_d = 1'b1;
      end
      if (done_hit_i[chan] || (effect && eff_start_i)) begin
        lost_pend_d = 1'b0;
      end
    end

    always_comb begin : run_state
      state_d        = state_q;
      in_flight_d    = in_flight_q;
      stop_pend_d    = stop_pend_q;
      stop_quiesce_d = stop_quiesce_q;
      lost_stop      = 1'b0;
      if (grant_hit_i[chan]) begin
        in_flight_d = 1'b1;
        if (state_q == ChanStarting) begin
          state_d = ChanRunning;
        end
      end
      if (stream_lost && !lost_busy) begin
        state_d   = ChanOverrun;
        lost_stop = 1'b1;
      end
      // A quiesce stop raises no event: it wins over a lost stream in the same cycle.
      if (quiesce_now && !lost_busy) begin
        state_d   = ChanQuiesced;
        lost_stop = 1'b0;
      end else if (quiesce_now && !stop_pend_q) begin
        stop_pend_d    = 1'b1;
        stop_quiesce_d = 1'b1;
      end
      if (done_hit_i[chan]) begin
        if (stop_pend_q) begin
          state_d        = stop_quiesce_q ? ChanQuiesced : ChanIdle;
          stop_pend_d    = 1'b0;
          stop_quiesce_d = 1'b0;
        end else if (quiesce_now) begin
          state_d        = ChanQuiesced;
          stop_pend_d    = 1'b0;
          stop_quiesce_d = 1'b0;
        end else if (done_cfg_error_i) begin
          state_d = ChanCfgError;
        end else if (done_overrun_i || lost_pend_q || stream_lost) begin
          state_d   = ChanOverrun;
          lost_stop = lost_pend_q || stream_lost;
        end
      end
      if (wb_hit_i[chan]) begin
        in_flight_d = 1'b0;
      end
      if (effect) begin
        if (eff_stop_i) begin
          state_d        = ChanIdle;
          stop_pend_d    = 1'b0;
          stop_quiesce_d = 1'b0;
        end else if (eff_stop_pend_i) begin
          stop_pend_d = 1'b1;
        end else if (eff_cfg_error_i) begin
          state_d = ChanCfgError;
        end else if (eff_start_i) begin
          state_d = ChanStarting;
        end
      end
    end

    always_comb begin : band_select
      band_d = band_q;
      if (effect && eff_start_i) begin
        band_d = eff_band_i;
      end
    end

    // Loop gate. Order within a cycle: START, then the slot end, then the update against the
    // new epoch, so an update that lands with the boundary of the epoch before it is not lost.
    always_comb begin : gate_state
      loop_closed_d = loop_closed_q;
      at_bnd_d      = at_bnd_q;
      have_cur_d    = have_cur_q;
      have_next_d   = have_next_q;
      epoch_d       = epoch_q;
      if (effect && eff_start_i) begin
        loop_closed_d = eff_loop_closed_i;
        at_bnd_d      = 1'b1;
        have_cur_d    = 1'b1;
        have_next_d   = 1'b1;
        epoch_d       = '0;
      end
      if (done_hit_i[chan]) begin
        at_bnd_d = done_closed_i;
        if (done_closed_i) begin
          epoch_d     = epoch_q + 1'b1;
          have_cur_d  = have_next_q;
          have_next_d = 1'b0;
        end
      end
      if (upd_hit_i[chan]) begin
        if (upd_target_i == epoch_d) begin
          have_cur_d = 1'b1;
        end else if (upd_target_i == epoch_d + 1'b1) begin
          have_next_d = 1'b1;
        end
      end
      gate_closed_d = loop_closed_d && at_bnd_d && !have_cur_d;
    end

    // Key flags. A key is requested after every change of what the channel waits for: the
    // slot end's write-back, a START's write, a check that found the samples not yet written,
    // the start of its band for a starting channel, and the update that opens a closed gate.
    always_comb begin : key_flags
      key_valid_d  = key_valid_q;
      rekey_d      = rekey_q;
      keying_d     = keying_q;
      late_valid_d = late_valid_q;
      if (pick_hit_i[chan]) begin
        keying_d = 1'b1;
        rekey_d  = 1'b0;
      end
      if (key_wr_hit_i[chan]) begin
        keying_d    = 1'b0;
        key_valid_d = 1'b1;
      end
      if (grant_hit_i[chan] || (effect && eff_start_i)) begin
        key_valid_d = 1'b0;
      end
      if (wb_hit_i[chan] || start_wb_hit_i[chan] || recheck_hit_i[chan]
          || (band_started && (state_q == ChanStarting))
          || (gate_closed_o[chan] && !gate_closed_d && !in_flight_q)) begin
        rekey_d = 1'b1;
      end
      if (effect && eff_start_i) begin
        rekey_d      = 1'b0;
        late_valid_d = 1'b0;
      end
      if (!((state_d == ChanStarting) || (state_d == ChanRunning))) begin
        rekey_d = 1'b0;
      end
      if (late_hit_i[chan]) begin
        late_valid_d = 1'b1;
      end
      key_load = key_wr_hit_i[chan] || sweep_hit_i[chan];
      key_d    = key_wr_hit_i[chan] ? key_wr_i : sweep_key_i;
    end

    `ACG_FF(state_q, state_d, ChanIdle, clk_i, rst_ni)
    `ACG_FF(in_flight_q, in_flight_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(stop_pend_q, stop_pend_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(stop_quiesce_q, stop_quiesce_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(lost_pend_q, lost_pend_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(band_q, band_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(loop_closed_q, loop_closed_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(at_bnd_q, at_bnd_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(have_cur_q, have_cur_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(have_next_q, have_next_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(epoch_q, epoch_d, '0, clk_i, rst_ni)
    `ACG_FF(gate_closed_o[chan], gate_closed_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(key_valid_q, key_valid_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(rekey_q, rekey_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(keying_q, keying_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(late_valid_q, late_valid_d, 1'b0, clk_i, rst_ni)
    `ACG_FFLNR(key_q, key_d, key_load, clk_i)

    // The event is raised only if the channel does end in ChanOverrun (a STOP in the same
    // cycle wins).
    assign lost_evt_o[chan] = lost_stop && (state_d == ChanOverrun);
    assign state_o[chan] = state_q;
    assign in_flight_o[chan] = in_flight_q;
    assign band_o[chan] = band_q;
    assign parked_o[chan] = !in_flight_q && (!runs || at_bnd_q);
    assign late_valid_o[chan] = late_valid_q;
    assign key_o[chan] = key_q;
    assign key_valid_o[chan] = key_valid_q;
    assign rekey_o[chan] = rekey_q;
    assign keying_o[chan] = keying_q;
    assign elig_o[chan]       = runs && !in_flight_q && !stop_pend_q && band_running
                             && key_valid_q && !rekey_q && !keying_q && !(drain_i && at_bnd_q);
    assign pick_o[chan] = elig_o[chan] && !check_hit_i[chan];
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_bands, NumBands inside {1, 2})

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(grant_hit_onehot, $onehot0(grant_hit_i), clk_i, rst_ni)
  `ACG_ASSERT(done_hit_onehot, $onehot0(done_hit_i), clk_i, rst_ni)
  `ACG_ASSERT(check_hit_onehot, $onehot0(check_hit_i), clk_i, rst_ni)
  `ACG_ASSERT(key_wr_onehot, $onehot0(key_wr_hit_i), clk_i, rst_ni)
  for (genvar chan = 0; chan < NumLocal; chan++) begin : gen_check_chan
    logic state_known;  // one of the six run states

    assign state_known = state_o[chan] inside {ChanIdle, ChanStarting, ChanRunning, ChanOverrun,
                                               ChanCfgError, ChanQuiesced};

    `ACG_ASSERT(state_legal, state_known, clk_i, rst_ni)
    // A grant goes only to a channel that took part in the selection.
    `ACG_ASSERT(grant_eligible, grant_hit_i[chan] |-> elig_o[chan], clk_i, rst_ni)
    // A slot end comes only for a channel in flight.
    `ACG_ASSUME(done_in_flight, done_hit_i[chan] |-> in_flight_o[chan], clk_i, rst_ni)
    // A channel whose band stopped or restarted never takes another grant on that stream.
    `ACG_ASSERT(lost_pend_in_flight, gen_chan[chan].lost_pend_q |-> in_flight_o[chan], clk_i,
                rst_ni)
    `ACG_ASSERT(keying_once, pick_hit_i[chan] |-> !gen_chan[chan].keying_q, clk_i, rst_ni)
  end
`endif

endmodule
