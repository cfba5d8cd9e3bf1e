// Epoch-record assembly: the epoch stream of the tracking-loop engine (one record per channel
// and epoch) becomes epoch records of SlotBeats 128-bit beats in the layout of doc/formats.rst
// ("Epoch record").
//
// A record is taken in one cycle into the record register, which then sends one beat per
// cycle; the next record is taken in the cycle its last beat leaves, so records follow each
// other without a gap. A record is kept (kept_o) when the epoch ring runs and its queue has
// room for the whole record beside the beats still in the register. Otherwise, while the ring
// runs, it waits (epoch_ready_o low) as long as the ring has a free slot for it (slot_room_i),
// and is taken and dropped (drop_o) when it has none; while the ring does not run it is taken
// and discarded at once, counted as dropped when the ring is stopped on an error (stopped_i).
// epoch_ready_o never depends on epoch_valid_i. slot_room_i lags a kept record by three cycles
// and a kept record holds the register for SlotBeats cycles, so the flag is current at every
// decision.
// Latency: the first beat of a kept record is at beat_o the cycle after it was taken.
// Handshakes: epoch_* and beat_* valid/ready; drop_o a one-cycle pulse.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_dma_rec_epoch #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type epoch_rec_in_t = logic,  // epoch output with loop and lock fields
  parameter type rec_beat_t = logic,  // record beat with end-of-record marker
  parameter int unsigned QueueBeats = acg_dma_pkg::EpochQueueBeats,
  localparam int unsigned FreeWidth = $clog2(QueueBeats + 1)
) (
  input  logic                          clk_i,          // core clock
  input  logic                          rst_ni,         // core reset
  // Epoch stream of the tracking-loop engine
  input  logic                          epoch_valid_i,  // a record is offered
  output logic                          epoch_ready_o,  // taken (kept or dropped)
  input  epoch_rec_in_t                 epoch_i,        // the record
  // Epoch ring state
  input  logic                          ring_open_i,    // the ring takes records
  input  logic          [FreeWidth-1:0] queue_free_i,   // free beats in its queue
  input  logic                          slot_room_i,    // a free slot for the next record
  input  logic                          stopped_i,      // stopped on an error
  // Record beats to the epoch ring
  output logic                          beat_valid_o,   // a beat is offered
  input  logic                          beat_ready_i,   // the ring takes it
  output rec_beat_t                     beat_o,         // the beat
  // Status
  output logic                          kept_o,         // a record kept (pulse)
  output logic                          drop_o,         // a record dropped (pulse)
  output logic                          idle_o          // no record held
);

  import acg_pkg::*;

  localparam int unsigned SlotBeats = acg_dma_pkg::epoch_slot_beats(Cfg.num_fingers);
  localparam int unsigned NF = Cfg.num_fingers;
  localparam int unsigned IdxWidth = $clog2(SlotBeats);

  typedef logic [SlotBeats-1:0][AxiDataWidth-1:0] rec_beats_t;
  typedef logic [IdxWidth-1:0] idx_t;

  // Record layout of doc/formats.rst: header beats 0..3, then two fingers per beat.
  function automatic rec_beats_t format_record(epoch_rec_in_t rec);
    rec_beats_t beats;
    beats             = '0;
    beats[0][7:0]     = RecEpoch;
    beats[0][15:8]    = 8'(rec.epoch.chan);
    beats[0][31:16]   = 16'(rec.epoch.flags);
    beats[0][63:32]   = rec.epoch.epoch_idx;
    beats[0][111:64]  = rec.epoch.start_idx;
    beats[0][119:112] = 8'(rec.band);
    beats[0][127:120] = 8'(rec.lock.status);
    beats[1][47:0]    = rec.epoch.end_idx;
    beats[1][61:48]   = rec.epoch.code_chip;
    beats[1][95:64]   = rec.epoch.code_frac;
    beats[1][127:96]  = rec.epoch.carr_phase;
    beats[2][31:0]    = rec.epoch.carr_cycles;
    beats[2][63:32]   = rec.epoch.code_rate;
    beats[2][95:64]   = rec.epoch.carr_rate;
    beats[2][111:96]  = rec.lock.cn0;
    beats[3][31:0]    = rec.pll_disc;
    beats[3][63:32]   = rec.fll_disc;
    beats[3][95:64]   = rec.dll_disc;
    beats[3][99:96]   = rec.epoch.gen;
    beats[3][100]     = rec.lock.sym_end;
    beats[3][101]     = rec.lock.sym_valid;
    beats[3][102]     = rec.lock.sym_bit;
    beats[3][118:103] = rec.lock.sym_soft;
    beats[3][119]     = rec.lock.fll_corr;
    for (int unsigned f = 0; f < NF; f++) begin
      beats[4+f/2][64*(f%2)+:32]    = rec.epoch.acc_i[f];
      beats[4+f/2][64*(f%2)+32+:32] = rec.epoch.acc_q[f];
    end
    return beats;
  endfunction

  logic                     held_d;
  logic                     held_q;
  idx_t                     beat_idx_d;
  idx_t                     beat_idx_q;
  rec_beats_t               beats_q;
  logic                     load;
  logic                     keep;
  logic                     hold;
  logic                     reg_free;
  logic                     last_beat;
  logic                     beat_hs;
  logic       [FreeWidth:0] beats_owed;

  // ---------------------------------------------------------------------------------------------
  // Keep or drop: the queue must take the beats still in the register and this whole record
  // ---------------------------------------------------------------------------------------------
  assign last_beat = (beat_idx_q == idx_t'(SlotBeats - 1));
  assign beat_valid_o = held_q;
  assign beat_hs = beat_valid_o && beat_ready_i;

  always_comb begin : room
    reg_free = !held_q || (beat_hs && last_beat);
    beats_owed = held_q ? ((FreeWidth + 1)'(SlotBeats) - (FreeWidth + 1)'(beat_idx_q)) : '0;
    keep       = ring_open_i
              && ((FreeWidth + 1)'(queue_free_i) >= beats_owed + (FreeWidth + 1)'(SlotBeats));
    // No queue room but a free slot: the queue drains as memory takes the bursts, so wait.
    hold = ring_open_i && !keep && slot_room_i;
  end

  // epoch_ready_o never depends on epoch_valid_i.
  assign epoch_ready_o = keep ? reg_free : !hold;
  assign load = epoch_valid_i && keep && reg_free;
  assign kept_o = load;
  assign drop_o = epoch_valid_i && !keep && (ring_open_i ? !slot_room_i : stopped_i);

  // ---------------------------------------------------------------------------------------------
  // Record register and beat counter
  // ---------------------------------------------------------------------------------------------
  always_comb begin : serializer
    held_d     = held_q;
    beat_idx_d = beat_idx_q;
    if (beat_hs) begin
      beat_idx_d = last_beat ? '0 : beat_idx_q + 1'b1;
      held_d     = !last_beat;
    end
    if (load) begin
      held_d     = 1'b1;
      beat_idx_d = '0;
    end
  end

  always_comb begin : beat_out
    beat_o      = '0;
    beat_o.data = beats_q[beat_idx_q];
    beat_o.last = last_beat;
    idle_o      = !held_q;
  end

  `ACG_FF(held_q, held_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(beat_idx_q, beat_idx_d, '0, clk_i, rst_ni)
  `ACG_FFLNR(beats_q, format_record(epoch_i), load, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_beat_width, $bits(rec_beat_t) == AxiDataWidth + 1)
  `ACG_ASSERT_INIT(check_queue, QueueBeats >= 2 * SlotBeats)
  `ACG_ASSERT_INIT(check_chan_width, $clog2(Cfg.num_channels) <= 8)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(beat_valid_held, beat_valid_o && !beat_ready_i |=> beat_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(beat_stable, beat_valid_o && !beat_ready_i |=> $stable(beat_o), clk_i, rst_ni)
  `ACG_ASSERT(beat_idx_in_range, 32'(beat_idx_q) < SlotBeats, clk_i, rst_ni)
  // A kept record always fits: the ring never back-pressures the register.
  `ACG_ASSERT(kept_record_fits, beat_valid_o && ring_open_i |-> beat_ready_i, clk_i, rst_ni)
  `ACG_ASSERT(epoch_valid_known, !$isunknown(epoch_valid_i), clk_i, rst_ni)
  `ACG_ASSUME(epoch_valid_held, epoch_valid_i && !epoch_ready_o |=> epoch_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(epoch_stable, epoch_valid_i && !epoch_ready_o |=> $stable(epoch_i), clk_i, rst_ni)
  // A drop never comes with a load; while the ring runs only when no slot is free for the record
  // and the queue has no room; otherwise only when the ring is stopped on an error. A record
  // with a free slot is held, never dropped.
  `ACG_ASSERT(drop_not_load, !(drop_o && load), clk_i, rst_ni)
  logic chk_no_queue_room;

  assign chk_no_queue_room = (FreeWidth + 1)'(queue_free_i)
                           < beats_owed + (FreeWidth + 1)'(SlotBeats);

  `ACG_ASSERT(drop_only_without_room, drop_o && ring_open_i |-> !slot_room_i && chk_no_queue_room,
              clk_i, rst_ni)
  `ACG_ASSERT(drop_stopped, drop_o && !ring_open_i |-> stopped_i, clk_i, rst_ni)
  `ACG_ASSERT(held_with_room,
              epoch_valid_i && !epoch_ready_o |-> ring_open_i && (slot_room_i || !reg_free), clk_i,
              rst_ni)
  `ACG_COVER(cover_hold, epoch_valid_i && hold, clk_i, rst_ni)
  `ACG_COVER(cover_drop, drop_o, clk_i, rst_ni)
  `ACG_COVER(cover_back_to_back, load && held_q, clk_i, rst_ni)
`endif

endmodule
