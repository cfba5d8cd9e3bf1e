// Tracking-loop engine definitions: discriminator and filter formats, the CORDIC arctangent
// table, the coefficient sets, the per-channel words of the context RAM, the record-buffer side
// fields, the epoch-slot schedule and the offsets of the register window. The numbers are those
// of doc/units/loop.rst.
`include "acg/acg_types.svh"

package acg_loop_pkg;

  // -------------------------------------------------------------------------------------------
  // Default interface types: those of the file list's configuration, so that the engine builds
  // as a top of its own; acg_top passes its own types as parameters.
  // -------------------------------------------------------------------------------------------
  `ACG_TYPEDEF_CORE(acg_pkg::AcgCfgDefault)

  // -------------------------------------------------------------------------------------------
  // Formats
  // -------------------------------------------------------------------------------------------
  localparam int unsigned ErrWidth = 16;  // e_p, e_f (cycles x 2^16), e_d (x 2^15)
  localparam int unsigned NormWidth = 16;  // block-normalized prompt
  localparam int unsigned AccWidth = acg_pkg::AccWidth;  // finger accumulators and symbol sums
  localparam int unsigned RateWidth = 32;  // NCO words
  localparam int unsigned PhaseWidth = 32;  // p: phase units (2^-32 cycle), modulo one cycle
  localparam int unsigned WideWidth = 48;  // w, a, yp, s, v
  localparam int unsigned CodeIntWidth = 52;  // C, 2^-20 NCO-word units
  localparam int unsigned CodeFracBits = 20;
  localparam int unsigned DeltaWidth = 24;  // residual words D, D1 and the command vq
  localparam int unsigned SampWidth = 22;  // samples per epoch N
  localparam int unsigned RatioWidth = 20;  // carrier-to-code aiding ratio, signed
  localparam int unsigned RatioFracBits = 24;
  localparam int unsigned EnvWidth = 33;  // envelope of one finger, unsigned
  localparam int unsigned DivWidth = 16;  // divider operands and quotient bits
  localparam int unsigned QuarterBits = 2;  // q: -1, 0, +1

  // -------------------------------------------------------------------------------------------
  // Epoch-slot schedule. Time is divided into slots of EpochCycles cycles; an epoch is claimed
  // in a slot's first cycle (t = 0) and every operation takes place at a fixed offset t from
  // it. A resource is used at most once per offset modulo EpochCycles, so the epochs of
  // consecutive slots never collide. A register written at t is read at most at t + 8 (the
  // next epoch writes it then); longer-lived values sit in slot-indexed banks.
  // -------------------------------------------------------------------------------------------
  localparam int unsigned EpochCycles = 8;
  localparam int unsigned SlotWidth = 3;  // slot counter: the 8 slots of the last 64 cycles

  // Intake (acg_loop): claim, context words, switch, decisions, accept.
  localparam int unsigned TClaim = 0;  // claim; context word 0 read
  localparam int unsigned TWord2Rd = 1;  // word 0 at the RAM output; word 2 read
  localparam int unsigned TSwitch = 2;  // parameter switch; word 2 switch write; word 3 read
  localparam int unsigned TDecide = 3;  // word 3 switch write; profile and initialization
  localparam int unsigned TAccept = 4;  // epoch taken; record entry and word 0 written
  // Front (acg_loop_front): normalization, envelopes, CORDIC, divider.
  localparam int unsigned TAbs = 5;
  localparam int unsigned TMax = 6;
  localparam int unsigned TBitlen = 7;
  localparam int unsigned TCordicLoad = 8;  // also the envelopes
  localparam int unsigned TNumDen = 9;
  localparam int unsigned TDenBitlen = 10;
  localparam int unsigned TDivLoad = 11;
  localparam int unsigned TCordicOut = 16;  // th registered at the end of this cycle
  localparam int unsigned TDivOut = 19;  // e_d registered at the end of this cycle
  // Filter (acg_loop_filt).
  localparam int unsigned TSideARd = 18;  // record entry read: D, N, decisions
  localparam int unsigned TWord1Rd = 19;  // context word 1 read
  localparam int unsigned TYIssue = 20;
  localparam int unsigned TDisc = 21;  // discriminators; record fields written
  localparam int unsigned TY = 22;
  localparam int unsigned TPred = 23;  // m, fp, time update
  localparam int unsigned TT6Issue = 23;
  localparam int unsigned TSum = 24;
  localparam int unsigned TT7Issue = 24;
  localparam int unsigned TQIssue = 25;
  localparam int unsigned TFll = 25;
  localparam int unsigned TF2Issue = 26;
  localparam int unsigned TCode = 26;  // C'
  localparam int unsigned TF3Issue = 27;
  localparam int unsigned TNu = 27;
  localparam int unsigned TFk = 27;
  localparam int unsigned TK1Issue = 28;
  localparam int unsigned TK2Issue = 29;
  localparam int unsigned TK3Issue = 30;
  localparam int unsigned TV1Issue = 30;
  localparam int unsigned TPNew = 30;
  localparam int unsigned TWNew = 31;
  localparam int unsigned TANew = 32;
  localparam int unsigned TP2 = 32;
  localparam int unsigned TW2 = 33;  // also pc
  localparam int unsigned TWord1Wr = 33;
  localparam int unsigned TGIssue = 34;
  localparam int unsigned TV = 36;
  localparam int unsigned TWord3LRd = 37;
  localparam int unsigned TWIssue = 37;
  localparam int unsigned TWord2LRd = 38;
  localparam int unsigned TSideBRd = 38;  // record entry read: words, update fields
  localparam int unsigned TFc = 39;
  localparam int unsigned TComplete = 39;  // the record entry may be read out from here
  localparam int unsigned TBase = 40;  // P, BC'
  localparam int unsigned TKaHiIssue = 41;
  localparam int unsigned TCarr = 41;
  localparam int unsigned TKaLoIssue = 43;
  localparam int unsigned TKaHi = 43;
  localparam int unsigned TAlt = 44;
  localparam int unsigned TKa = 45;
  localparam int unsigned TCodeBase = 46;
  localparam int unsigned TWords = 47;
  localparam int unsigned TPush = 48;  // update into the queue; context word 2 written
  localparam int unsigned TLast = TPush;
  // Windows of EpochCycles an epoch spans after its claim window (interlock depth).
  localparam int unsigned FlightWindows = TLast / EpochCycles;

  // -------------------------------------------------------------------------------------------
  // CORDIC (vectoring mode, two micro-rotations per cycle)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CordicIters = 15;
  localparam int unsigned CordicGuardBits = 2;  // X, Y = 4 x input
  localparam int unsigned CordicXyWidth = 20;  // X, Y registers, signed
  localparam int unsigned CordicZWidth = 18;  // angle register, cycles x 2^18, wrapping

  typedef logic [CordicZWidth-1:0] cordic_angle_t;

  // ATAN[i] = round(2^18 * atan(2^-i) / (2 pi)), i = 0 .. 14.
  function automatic cordic_angle_t cordic_atan(int unsigned i);
    cordic_angle_t value;
    case (i)
      0:       value = 18'd32768;
      1:       value = 18'd19344;
      2:       value = 18'd10221;
      3:       value = 18'd5188;
      4:       value = 18'd2604;
      5:       value = 18'd1303;
      6:       value = 18'd652;
      7:       value = 18'd326;
      8:       value = 18'd163;
      9:       value = 18'd81;
      10:      value = 18'd41;
      11:      value = 18'd20;
      12:      value = 18'd10;
      13:      value = 18'd5;
      14:      value = 18'd3;
      default: value = '0;
    endcase
    return value;
  endfunction

  // Pre-rotation angle of a left half-plane vector: half a cycle.
  localparam cordic_angle_t CordicHalfCycle = 18'h2_0000;

  // -------------------------------------------------------------------------------------------
  // Coefficient sets
  // -------------------------------------------------------------------------------------------
  localparam int unsigned SetsPerBand = 4;
  localparam int unsigned MaxSets = 8;  // register layout: sets 0 .. 7
  localparam int unsigned SetWidth = 3;
  localparam int unsigned NumCoefs = 10;
  localparam int unsigned CoefMantWidth = 16;
  localparam int unsigned CoefShiftWidth = 6;

  // Index of each coefficient inside a set.
  localparam int unsigned CoefK1 = 0;  // PLL innovation into p
  localparam int unsigned CoefK2 = 1;  // PLL innovation into w
  localparam int unsigned CoefK3 = 2;  // PLL innovation into a
  localparam int unsigned CoefF2 = 3;  // FLL innovation into w
  localparam int unsigned CoefF3 = 4;  // FLL innovation into a
  localparam int unsigned CoefG = 5;  // controller phase gain
  localparam int unsigned CoefW = 6;  // phase advance to NCO words
  localparam int unsigned CoefQ = 7;  // symbol mean
  localparam int unsigned CoefD6 = 8;  // DLL error to the code output
  localparam int unsigned CoefD7 = 9;  // DLL error into C

  typedef struct packed {
    logic [CoefShiftWidth-1:0] shift;  // value = mant x 2^-shift
    logic [CoefMantWidth-1:0]  mant;
  } loop_coef_t;

  typedef struct packed {
    logic coh_sym;   // coherent integration over the lock unit's symbols
    logic fll_wide;  // four-quadrant FLL with the consecutive-quarter rule
  } loop_mode_t;

  typedef loop_coef_t [NumCoefs-1:0] loop_coef_set_t;

  // -------------------------------------------------------------------------------------------
  // Per-channel parameters (groups of the WRITE command)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned GroupCtrl = 0;
  localparam int unsigned GroupProf = 1;
  localparam int unsigned GroupAid = 2;
  localparam int unsigned GroupOvr = 3;
  localparam int unsigned NumGroups = 4;

  typedef struct packed {
    logic       lock_sel;       // 1: profile on the optimistic lock, 0: pessimistic
    logic [2:0] fl;             // late finger
    logic [2:0] fp;             // prompt finger
    logic [2:0] fe;             // early finger
    logic       band;           // band of the channel, kept for the host
    logic       pilot;          // four-quadrant PLL and FLL
    logic       host_override;  // updates carry the host override words
    logic       enable;         // write loop updates
  } loop_ctrl_t;

  typedef struct packed {
    logic [SetWidth-1:0] set_long;
    logic [SetWidth-1:0] set_track;
    logic [SetWidth-1:0] set_pull;
  } loop_sets_t;

  typedef struct packed {
    logic [RateWidth-1:0] code;  // HK (or OK), signed
    logic [RateWidth-1:0] carr;  // HC (or OC), signed
  } loop_words_t;

  // Switch condition of the pending groups.
  typedef enum logic [1:0] {
    SwitchNow    = 2'd0,  // WRITE timing 0 (never pending)
    SwitchCommit = 2'd1,  // the next host commit or START of the channel
    SwitchEpoch  = 2'd2   // the first epoch at or after STG_AT_EPOCH
  } loop_switch_e;

  typedef struct packed {
    acc_t ql;
    acc_t il;
    acc_t qp;
    acc_t ip;
    acc_t qe;
    acc_t ie;
  } loop_six_t;  // early, prompt and late I and Q

  // -------------------------------------------------------------------------------------------
  // Context RAM: four words per channel at address {channel, word}
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CtxWords = 4;
  localparam int unsigned CtxWordBits = 2;
  localparam logic [CtxWordBits-1:0] CtxFront = 2'd0;
  localparam logic [CtxWordBits-1:0] CtxPred = 2'd1;
  localparam logic [CtxWordBits-1:0] CtxBase = 2'd2;
  localparam logic [CtxWordBits-1:0] CtxAid = 2'd3;

  // Word 0: front parameters, pending control and profile, the symbol sums.
  typedef struct packed {
    loop_ctrl_t           ctrl;
    loop_sets_t           sets;
    loop_ctrl_t           pend_ctrl;
    loop_sets_t           pend_sets;
    logic [NumGroups-1:0] pend_mask;
    loop_switch_e         pend_mode;
    logic [31:0]          pend_epoch;
    loop_six_t            sums;
    logic                 full;          // the symbol is being summed
    logic                 prev_sym_end;  // the last epoch ended a symbol
  } ctx_front_t;

  // Word 1: the carrier predictor, the FLL reference and the code integrator.
  typedef struct packed {
    logic [PhaseWidth-1:0]          p;
    logic signed [WideWidth-1:0]    w;
    logic signed [WideWidth-1:0]    a;
    logic signed [WideWidth-1:0]    yp;
    logic signed [WideWidth-1:0]    s;
    logic signed [QuarterBits-1:0]  q;
    logic signed [ErrWidth-1:0]     thr;
    logic                           rv;
    logic signed [CodeIntWidth-1:0] c;
  } ctx_pred_t;

  // Word 2: base words, the last update's words, the aiding ratio.
  typedef struct packed {
    logic [RateWidth-1:0]         bc;
    logic [RateWidth-1:0]         bk;
    logic [RateWidth-1:0]         uc;
    logic [RateWidth-1:0]         uk;
    logic                         up;
    logic signed [RatioWidth-1:0] ratio;
    logic signed [RatioWidth-1:0] pend_ratio;
  } ctx_base_t;

  // Word 3: aiding and override words, active and pending.
  typedef struct packed {
    loop_words_t aid;
    loop_words_t ovr;
    loop_words_t pend_aid;
    loop_words_t pend_ovr;
  } ctx_aid_t;

  localparam int unsigned CtxWidth = $bits(ctx_pred_t);

  // -------------------------------------------------------------------------------------------
  // Record-buffer side fields: what the intake decided, for the filter's later stages
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic signed [DeltaWidth-1:0] d;              // residual word of the epoch
    logic signed [DeltaWidth-1:0] d1;             // residual word of the next epoch
    logic [SampWidth-1:0]         n;              // samples in the epoch
    logic [SetWidth-1:0]          set;            // coefficient set
    logic                         pilot;
    logic                         wide;
    logic                         long_int;       // coherent symbol integration
    logic                         meas;           // the period ends: measure
    logic                         s_start;        // the symbol sum restarts
    logic                         s_acc;          // the symbol sum accumulates
    logic                         init;
    logic                         host_override;
    logic                         upd;            // an update is written
    logic                         corr;           // the false-lock correction is applied
    logic                         partial;
    logic                         lane;           // lane bit of the channel (0 with one lane)
  } loop_side_t;

  // Discriminator fields of a record, written at TDisc.
  typedef struct packed {
    logic                       corr;
    logic signed [ErrWidth-1:0] dll;
    logic signed [ErrWidth-1:0] fll;
    logic signed [ErrWidth-1:0] pll;
  } loop_fields_t;

  // -------------------------------------------------------------------------------------------
  // Register window 0x0A000 .. 0x0AFFF (offsets from its base, the low 12 address bits)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned LoopWindowBits = 12;

  typedef logic [LoopWindowBits-1:0] loop_reg_off_t;

  localparam loop_reg_off_t RegLoopCmd = 12'h000;
  localparam loop_reg_off_t RegLoopCmdStatus = 12'h004;
  localparam loop_reg_off_t RegStgCtrl = 12'h010;
  localparam loop_reg_off_t RegStgSets = 12'h014;
  localparam loop_reg_off_t RegStgRatio = 12'h01C;
  localparam loop_reg_off_t RegStgCarrAid = 12'h020;
  localparam loop_reg_off_t RegStgCodeAid = 12'h024;
  localparam loop_reg_off_t RegStgCarrOvr = 12'h028;
  localparam loop_reg_off_t RegStgCodeOvr = 12'h02C;
  localparam loop_reg_off_t RegStgAtEpoch = 12'h030;
  localparam loop_reg_off_t RegLoopRb = 12'h040;  // LOOP_RB[k] at + 4k, k = 0..15
  localparam int unsigned LoopRbWords = 16;
  localparam loop_reg_off_t RegLoopEpochs = 12'h080;
  localparam loop_reg_off_t RegLoopUpdates = 12'h084;
  localparam loop_reg_off_t RegLoopSwitches = 12'h088;
  localparam loop_reg_off_t RegCoef = 12'h100;  // COEF[s][k] at + 0x40 s + 4 k
  localparam loop_reg_off_t RegSetModeOff = 12'h028;  // SET_MODE[s] at + 0x40 s + 0x28

  // Reset value of STG_CTRL: early, prompt and late fingers 0, 1, 2.
  localparam logic [31:0] StgCtrlReset = 32'h0000_2100;

  // LOOP_CMD operations.
  typedef enum logic [3:0] {
    LoopCmdNone        = 4'd0,
    LoopCmdWrite       = 4'd1,  // staging groups into the channel's parameters
    LoopCmdRead        = 4'd2,  // active parameters into staging, state into LOOP_RB
    LoopCmdReset       = 4'd3,  // clear the state's valid flag
    LoopCmdReadPending = 4'd4   // pending groups into their staging registers
  } loop_cmd_op_e;

endpackage
