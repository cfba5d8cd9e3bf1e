// Correlator-lane definitions: the channel context kept in the channel state RAM between slots,
// the loop-shadow entry, and the lane-internal widths. The bit layout of lane_ctx_t is the
// context layout of doc/units/lane.rst; the accumulators are kept in their own RAM.
package acg_lane_pkg;

  // Epoch-output FIFO of a lane, in entries.
  localparam int unsigned EpochFifoDepth = 2;
  // Slots in flight in the lane pipeline at a time (one slot record each).
  localparam int unsigned SlotRecords = 2;

  // Context of a channel at its next sample (everything but the accumulators).
  typedef struct packed {
    acg_pkg::chan_gen_t                  gen;          // run generation, set by the START
    acg_codegen_pkg::code_nco_t          code;         // code NCO and generator state
    acg_codegen_pkg::history_t           history;      // replica bits of the 60 samples before
    logic [acg_pkg::CarrPhaseWidth-1:0]  carr_phase;   // carrier phase
    logic [acg_pkg::CarrCycleWidth-1:0]  carr_cycles;  // whole carrier cycles
    logic [acg_pkg::CodeRateWidth-1:0]   code_rate;    // NCO words in force
    logic [acg_pkg::CarrRateWidth-1:0]   carr_rate;
    logic [acg_pkg::ProfileWidth-1:0]    profile;      // finger-function profile in force
    logic [acg_pkg::TapSpacingWidth-1:0] tap_spacing;  // delay-line tap spacing - 1
    logic [acg_pkg::EpochIdxWidth-1:0]   epoch_idx;    // index of the open epoch
    acg_pkg::sample_idx_t                epoch_start;  // first sample of the open epoch
    acg_pkg::epoch_flags_t               flags;        // flags of the open epoch so far
  } lane_ctx_t;

  // Target epoch bits kept in a loop-shadow entry: the whole epoch index. An entry stays valid
  // until its channel's next START, so fewer bits would let a stale entry match a later boundary.
  localparam int unsigned LoopTargetWidth = acg_pkg::EpochIdxWidth;

  // Loop shadow entry: NCO words for the boundary that opens epoch target_epoch.
  typedef struct packed {
    logic [LoopTargetWidth-1:0]        target_epoch;
    logic [acg_pkg::CodeRateWidth-1:0] code_rate;
    logic [acg_pkg::CarrRateWidth-1:0] carr_rate;
  } loop_shadow_t;

  // Channel index widths large enough for every configuration (global, and local to a lane).
  localparam int unsigned ChanMaxWidth = $clog2(acg_pkg::MaxChannels);

  // A lane group, or a pad cycle of a window frame, on its way through the pipeline.
  typedef struct packed {
    logic                    valid;       // a group (possibly fully masked) is in the stage
    logic                    pad;         // a pad cycle after a window that ended early
    logic                    first;       // in the first window frame of its slot
    logic                    win_first;   // first group of its window
    logic                    frame_last;  // last cycle of its window frame: the window closes
    logic                    last;        // last group of its slot
    logic                    slot_end;    // last cycle of the slot's last window frame
    logic                    rec;         // slot record of its slot
    logic [ChanMaxWidth-1:0] lchan;       // local channel
    logic                    fresh;       // its slot opened an epoch: accumulators start at zero
  } lane_tok_t;

  // Widest pre-integration window (its lane groups divide num_fingers) and its sample count.
  localparam int unsigned WinSamplesMax = acg_pkg::MaxFingers * 8;
  localparam int unsigned WinCountWidth = $clog2(WinSamplesMax) + 1;

  // What stage F passes on for the window centre phase, held from the window's last group.
  typedef struct packed {
    logic [acg_pkg::CarrPhaseWidth-1:0] theta;  // carrier phase of the window's first sample
    logic [acg_pkg::CarrRateWidth-1:0]  rate;   // carrier rate in force
    logic [WinCountWidth-1:0]           count;  // samples in the window, 0..preint_samples
  } win_phase_t;

  // What the write-back keeps of a slot from its start.
  typedef struct packed {
    logic [ChanMaxWidth-1:0] chan;  // global channel
    logic [ChanMaxWidth-1:0] lchan;  // local channel
    logic [acg_pkg::BandSelWidth-1:0] band;  // band buffer the channel reads
    logic cfg_error;  // configuration refused: nothing runs, nothing stored
    lane_ctx_t ctx;  // context at the slot start, shadows applied
  } slot_start_t;

  // How a slot ended, from stage F (the code state comes from the code generator).
  typedef struct packed {
    logic                               closed;       // the epoch boundary ended the slot
    logic                               overrun;      // a group was not SbufOk
    acg_pkg::sample_idx_t               end_idx;      // first sample of the next slot
    logic [acg_pkg::CarrPhaseWidth-1:0] carr_phase;   // carrier NCO at end_idx
    logic [acg_pkg::CarrCycleWidth-1:0] carr_cycles;
  } slot_end_t;

  // COS[k] = round(63 * cos(2 pi (k + 0.5) / 64)), rounded half away from zero; SIN[k] is
  // COS[k - 16]. The quarter wave T[i] = COS[i], i = 0..15, gives the rest by symmetry:
  // COS[16 + i] = -T[15 - i], COS[32 + i] = -T[i], COS[48 + i] = T[15 - i].
  function automatic logic signed [acg_pkg::CarrAmpWidth-1:0] carr_cos(
    logic [acg_pkg::CarrTableIdxWidth-1:0] k);
    logic        [                      3:0] i;
    logic signed [acg_pkg::CarrAmpWidth-1:0] v;
    i = k[4] ? ~k[3:0] : k[3:0];
    case (i)
      4'd0:    v = 7'sd63;
      4'd1:    v = 7'sd62;
      4'd2:    v = 7'sd61;
      4'd3:    v = 7'sd59;
      4'd4:    v = 7'sd57;
      4'd5:    v = 7'sd54;
      4'd6:    v = 7'sd51;
      4'd7:    v = 7'sd47;
      4'd8:    v = 7'sd42;
      4'd9:    v = 7'sd38;
      4'd10:   v = 7'sd32;
      4'd11:   v = 7'sd27;
      4'd12:   v = 7'sd21;
      4'd13:   v = 7'sd15;
      4'd14:   v = 7'sd9;
      default: v = 7'sd3;
    endcase
    return (k[5] ^ k[4]) ? -v : v;
  endfunction

  function automatic logic signed [acg_pkg::CarrAmpWidth-1:0] carr_sin(
    logic [acg_pkg::CarrTableIdxWidth-1:0] k);
    return carr_cos(k - acg_pkg::CarrTableIdxWidth'(16));
  endfunction

  // Accumulator-RAM word width: I and Q of every finger and the overflow flag.
  function automatic int unsigned acc_word_width(int unsigned num_fingers);
    return 2 * num_fingers * acg_pkg::AccWidth + 1;
  endfunction

endpackage
