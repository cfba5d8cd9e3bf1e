// Acadia-GNSS shared definitions: the configuration struct, the two shipped configurations,
// named widths, encodings and the fixed-format records that cross unit boundaries.
//
// Types whose widths depend on the configuration (sample words, lane groups, finger arrays)
// are built by the macros of acg/acg_types.svh from a configuration value; the top level
// declares them once and hands them to the units as type parameters.
//
// The numeric contract behind every field here is doc/architecture.rst and doc/formats.rst.
package acg_pkg;

  // -------------------------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ports;         // RF sample ports, 1..4
    int unsigned port_sample_bits;  // sign/magnitude bits per I or Q component on the ports, 2|4
    int unsigned num_bands;         // band sample buffers, 1..2 (band 0 = L1/E1, 1 = L5/E5a)
    int unsigned sbuf_words;        // sample-buffer depth per band in eight-sample words, 2^n
    int unsigned sbuf_comp_bits;    // bits per stored I or Q component, 3|5
    int unsigned num_channels;      // tracking channels, 2^n, multiple of num_lanes
    int unsigned num_fingers;       // correlator fingers per channel, 4|8
    int unsigned num_lanes;         // correlator lanes, 1..2
    int unsigned lane_samples;      // samples per lane cycle, 4|8
    int unsigned preint_samples;    // pre-integration window: lane_samples x 2^k, k such that
                                    // the window's lane groups divide num_fingers
    int unsigned num_profiles;      // finger-function profiles in the profile table, 2^n
    int unsigned mcode_slots;       // memory-code slots of McodeSlotChips chips each
    int unsigned gc_sections;       // group-correlator sections
    int unsigned gc_taps;           // taps per group-correlator section
    int unsigned doppler_bins;      // Doppler bins of the post-integrator mixer bank
    int unsigned gc_codes_max;      // codes searched at once (code groups of sections), 2^n
    int unsigned acq_code_chips;    // chips of one acquisition code-RAM buffer, 2^n
    int unsigned integ_mem_bytes;   // post-integrator memory, bytes (16 per search bin)
    int unsigned integ_mem_rams;    // post-integrator memory, RAM instances
    int unsigned num_rings;         // DMA rings: epoch records, correlation maps, snapshots
    int unsigned dma_ring_bursts;   // DMA write bursts in flight per ring (response latency)
  } acg_cfg_t;

  // Handset dual-band, the main configuration.
  localparam acg_cfg_t AcgCfgHandset = '{
    num_ports:        4,
    port_sample_bits: 4,
    num_bands:        2,
    sbuf_words:       8192,
    sbuf_comp_bits:   5,
    num_channels:     128,
    num_fingers:      8,
    num_lanes:        2,
    lane_samples:     8,
    preint_samples:   16,
    num_profiles:     8,
    mcode_slots:      16,
    gc_sections:      16,
    gc_taps:          128,
    doppler_bins:     8,
    gc_codes_max:     4,
    acq_code_chips:   16384,
    integ_mem_bytes:  262144,
    integ_mem_rams:   6,
    num_rings:        3,
    dma_ring_bursts:  24
  };

  // Wearable L1, the smallest configuration.
  localparam acg_cfg_t AcgCfgWearable = '{
    num_ports:        1,
    port_sample_bits: 2,
    num_bands:        1,
    sbuf_words:       2048,
    sbuf_comp_bits:   3,
    num_channels:     8,
    num_fingers:      4,
    num_lanes:        1,
    lane_samples:     4,
    preint_samples:   16,
    num_profiles:     4,
    mcode_slots:      4,
    gc_sections:      2,
    gc_taps:          64,
    doppler_bins:     4,
    gc_codes_max:     2,
    acq_code_chips:   4096,
    integ_mem_bytes:  8192,
    integ_mem_rams:   6,
    num_rings:        3,
    dma_ring_bursts:  24
  };

  // The configuration a file list selects (rtl/acg_wearable.f defines ACG_CFG_WEARABLE).
`ifdef ACG_CFG_WEARABLE
  localparam acg_cfg_t AcgCfgDefault = AcgCfgWearable;
`else
  localparam acg_cfg_t AcgCfgDefault = AcgCfgHandset;
`endif

  // Limits every configuration must respect; acg_cfg_check() is called by every unit at
  // elaboration through `ACG_ASSERT_INIT.
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxBands = 2;
  localparam int unsigned MaxChannels = 256;
  localparam int unsigned MaxFingers = 8;
  localparam int unsigned MaxLanes = 2;

  function automatic bit acg_is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  function automatic bit acg_cfg_check(acg_cfg_t cfg);
    return (cfg.num_ports inside {[1 : MaxPorts]})
        && (cfg.port_sample_bits inside {2, 4})
        && (cfg.num_bands inside {[1 : MaxBands]})
        && acg_is_pow2(cfg.sbuf_words) && (cfg.sbuf_words >= 256)
        && (cfg.sbuf_comp_bits inside {3, 5})
        && (cfg.sbuf_comp_bits >= cfg.port_sample_bits + 1)
        && acg_is_pow2(cfg.num_channels) && (cfg.num_channels <= MaxChannels)
        && (cfg.num_fingers inside {4, 8})
        && (cfg.num_lanes inside {[1 : MaxLanes]})
        && (cfg.num_channels % cfg.num_lanes == 0)
        && (cfg.lane_samples inside {4, 8})
        && (cfg.preint_samples % cfg.lane_samples == 0)
        && acg_is_pow2(cfg.preint_samples / cfg.lane_samples)
        && (cfg.preint_samples / cfg.lane_samples <= cfg.num_fingers)
        && acg_is_pow2(cfg.num_profiles)
        && (cfg.mcode_slots >= 1)
        && acg_is_pow2(cfg.gc_sections) && (cfg.gc_sections >= 2)
        && acg_is_pow2(cfg.gc_taps) && (cfg.gc_taps >= 32) && (cfg.gc_taps <= 256)
        && acg_is_pow2(cfg.doppler_bins) && (cfg.doppler_bins >= 2)
        && (cfg.doppler_bins <= cfg.gc_taps / 16)
        && acg_is_pow2(cfg.gc_codes_max) && (cfg.gc_codes_max <= cfg.gc_sections)
        && (cfg.gc_codes_max <= 4)
        && acg_is_pow2(cfg.acq_code_chips) && (cfg.acq_code_chips >= 1024)
        && (cfg.acq_code_chips <= 16384)
        && (cfg.integ_mem_bytes == 16 * cfg.gc_sections * cfg.gc_taps * cfg.doppler_bins)
        && (cfg.integ_mem_rams == 6)
        && (cfg.num_rings == 3)
        && (cfg.dma_ring_bursts inside {[4 : 64]});
  endfunction

  // -------------------------------------------------------------------------------------------
  // Clock rates (Hz), for documentation and testbench timing only
  // -------------------------------------------------------------------------------------------
  localparam longint unsigned SampleClockHz = 64'd81_840_000;
  localparam longint unsigned CoreClockHz = 64'd409_200_000;
  localparam longint unsigned BusClockHz = 64'd400_000_000;

  // -------------------------------------------------------------------------------------------
  // Sample path
  // -------------------------------------------------------------------------------------------
  localparam int unsigned SampleIdxWidth = 48;  // absolute band sample index
  localparam int unsigned PortCountWidth = 48;  // free-running port sample counter
  localparam int unsigned SbufWordSamples = 8;  // samples per buffer word and per FIFO word
  localparam int unsigned MaxRfBits = 4;

  typedef logic [SampleIdxWidth-1:0] sample_idx_t;
  typedef logic [PortCountWidth-1:0] port_count_t;

  // Sign/magnitude sample formats on an RF port (per port, run time).
  typedef enum logic [0:0] {
    RfFmt2Bit = 1'b0,  // sign in bit [B-1], magnitude in bit [B-2]: levels +-1, +-3
    RfFmt4Bit = 1'b1   // sign in bit 3, magnitude in bits [2:0]: levels +-1 ... +-15
  } rf_fmt_e;

  // Decimation factors of the polyphase filter (port rate / band rate). The code is what the
  // front-end control register holds; any other code is refused.
  typedef enum logic [2:0] {
    Decim1  = 3'd0,  // filter bypassed
    Decim2  = 3'd1,
    Decim4  = 3'd2,  // 81.84 -> 20.46 Msps
    Decim5  = 3'd3,
    Decim10 = 3'd4,  // 81.84 -> 8.184 Msps
    Decim20 = 3'd5,  // 81.84 -> 4.092 Msps
    Decim40 = 3'd6   // 81.84 -> 2.046 Msps
  } decim_e;

  localparam int unsigned FirTapsPerPhase = 4;  // polyphase filter length = 4 x factor
  localparam int unsigned FirCoefWidth = 10;    // signed coefficient bits
  localparam int unsigned FirCoefFracBits = 8;  // coefficients sum to 2^8 (unity DC gain)
  localparam int unsigned FirShiftWidth = 4;    // output right shift 0..15

  localparam int unsigned SbufGuardSamples = 256;  // newest-to-oldest margin for a read

  // Scheduler slots: a lane runs one channel for up to SlotGroupsMax consecutive lane groups,
  // normally one whole epoch (a 1 ms epoch at 20.46 Msps is 2,558 groups of eight samples).
  localparam int unsigned SlotGroupsMax = 4096;
  localparam int unsigned SlotGroupsWidth = 13;     // 1..4096
  localparam int unsigned SlotGroupsMin = 16;       // shortest slot the scheduler grants
  localparam int unsigned SbufTagWidth = 2;         // burst tag echoed by a read port

  localparam int unsigned HistWindowWidth = 5;  // histogram window 2^(8+n) samples, n=0..12
  localparam int unsigned HistCountWidth = 21;  // one bin can hold a whole 2^20 window
  localparam int unsigned BlankCountWidth = 32;

  // Port configuration (register FE_CFG), applied to the port at its band's enable.
  typedef struct packed {
    logic [3:0]                 hist_win;   // histogram window 2^(8+n) samples, n <= 12
    logic [7:0]                 blank_win;  // blanking window W
    logic [3:0]                 blank_thr;  // blanking threshold, 0 = off
    logic [FirShiftWidth-1:0]   shift;      // output right shift, 8 = unity gain
    decim_e                     decim;
    rf_fmt_e                    fmt;
  } fe_cfg_t;

  // Band control (register BAND_CTRL).
  typedef struct packed {
    logic [1:0] port;    // source port
    logic       enable;
  } band_ctrl_t;

  // Port status as the register file sees it (core clock; crossed from the sample clock).
  typedef struct packed {
    logic                                 running;
    logic                                 fifo_overflow;  // sticky
    logic                                 captured;       // sticky
    logic                                 capture_lost;   // sticky
    logic [BlankCountWidth-1:0]           blank_count;
    logic [31:0]                          drop_count;
    port_count_t                          time_capture;
    port_count_t                          start_tag;
    logic [31:0]                          hist_seq;
    logic [15:0][HistCountWidth-1:0]      hist_i;
    logic [15:0][HistCountWidth-1:0]      hist_q;
  } fe_stat_t;

  // One-cycle clear requests from the register file (W1C writes) and the histogram hold.
  typedef struct packed {
    logic hist_hold;           // level: keep the readable histogram bank
    logic clr_fifo_overflow;
    logic clr_captured;        // clears captured and capture_lost
  } fe_clr_t;

  // Cause of a band stop.
  typedef enum logic [2:0] {
    BandStopNone      = 3'd0,  // the band did not stop
    BandStopDisable   = 3'd1,  // BAND_CTRL.enable cleared
    BandStopOverflow  = 3'd2,  // a FIFO overflow of its port
    BandStopPortReset = 3'd3,  // a reset of its port
    BandStopQuiesce   = 3'd4   // an accepted Q-Channel quiesce (power control)
  } band_stop_e;

  // Band status events for the register file.
  typedef struct packed {
    band_stop_e stop;          // one-cycle event: the band stopped, with its cause
    logic running;
    logic cfg_refused;         // one-cycle event: an enable was refused
    logic overflow_stop;       // one-cycle event: the band stopped on a FIFO overflow
  } band_evt_t;

  // Status of a sample-buffer read, per delivered lane group.
  typedef enum logic [1:0] {
    SbufOk         = 2'd0,  // every sample of the group written and not overwritten
    SbufNotWritten = 2'd1,  // the group reaches at or beyond the write pointer
    SbufOverrun    = 2'd2,  // the writer has lapped (part of) the group: data withheld
    SbufDisabled   = 2'd3   // the band is not running
  } sbuf_status_e;

  // -------------------------------------------------------------------------------------------
  // Code generator and NCOs
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CodeChipWidth = 14;       // chip index within a code period
  localparam int unsigned CodeFracWidth = 32;       // fractional chip
  localparam int unsigned CodeRateWidth = 32;       // chips per sample x 2^32, unsigned
  localparam logic [CodeRateWidth-1:0] CodeRateMax = 32'hA000_0000;  // 0.625 chip/sample
  localparam int unsigned LfsrMaxStages = 14;
  localparam int unsigned SecCodeMaxLen = 128;      // secondary-code chips
  localparam int unsigned SecIdxWidth = 7;
  localparam int unsigned McodeSlotChips = 4096;    // chips per memory-code slot
  localparam int unsigned DelayTaps = 16;           // replica delay-line positions
  localparam int unsigned TapSpacingMax = 4;        // samples between delay-line taps
  localparam int unsigned TapSpacingWidth = 2;      // tap spacing - 1
  localparam int unsigned ProfileWidth = 3;         // finger-function profile index
  localparam int unsigned BandSelWidth = 1;         // band buffer index
  localparam int unsigned FingerMaxNonzero = 4;     // nonzero weights per finger function
  localparam int unsigned EpochPeriodsWidth = 8;    // epoch length in code periods, 1..255
  localparam int unsigned EpochIdxWidth = 32;

  localparam int unsigned CarrPhaseWidth = 32;      // carrier cycles x 2^32
  localparam int unsigned CarrRateWidth = 32;       // carrier cycles per sample x 2^32, signed
  localparam int unsigned CarrCycleWidth = 32;      // whole carrier cycles (accumulated phase)
  localparam int unsigned CarrTableIdxWidth = 6;    // sin/cos table index = phase[31:26]
  localparam int unsigned CarrAmpWidth = 7;         // table amplitude, signed, |value| <= 63
  localparam int unsigned AccWidth = 32;            // finger accumulator, saturating

  // Finger-function weight codes (3-bit two's complement, restricted).
  typedef enum logic [2:0] {
    WeightZero   = 3'b000,
    WeightPlus1  = 3'b001,
    WeightPlus2  = 3'b010,
    WeightMinus2 = 3'b110,
    WeightMinus1 = 3'b111
  } finger_weight_e;

  localparam int unsigned WeightWidth = 3;
  typedef logic [DelayTaps-1:0][WeightWidth-1:0] finger_func_t;  // weight per delay-line tap

  // Code source of a channel.
  typedef enum logic [0:0] {
    CodeSrcLfsr   = 1'b0,  // dual-LFSR Gold generator
    CodeSrcMemory = 1'b1   // memory-code slot
  } code_src_e;

  // Channel configuration: written by the host (or the handover engine) while the channel is
  // stopped; read by the lane at the channel's first slot. Fields are explained in
  // doc/formats.rst, "Channel configuration".
  typedef struct packed {
    logic [BandSelWidth-1:0]     band;          // band buffer the channel reads
    code_src_e                   code_src;
    logic [4:0]                  mcode_slot;    // memory-code slot (CodeSrcMemory)
    logic [CodeChipWidth-1:0]    code_len;      // chips per code period, >= 2
    logic [3:0]                  lfsr_a_len;    // stages of register A, 2..14 (output stage)
    logic [LfsrMaxStages-1:0]    lfsr_a_taps;   // bit k-1 set: stage k feeds back
    logic [LfsrMaxStages-1:0]    lfsr_a_init;   // bit k-1: stage k at each period start
    logic [CodeChipWidth-1:0]    lfsr_a_short;  // reload A after this many chips, 0 = never
    logic [3:0]                  lfsr_b_len;
    logic [LfsrMaxStages-1:0]    lfsr_b_taps;
    logic [LfsrMaxStages-1:0]    lfsr_b_init;
    logic                        boc_en;        // BOC(1,1) subcarrier sign
    logic [SecIdxWidth:0]        sec_len;       // secondary-code length, 0 or 1 = none
    logic [SecCodeMaxLen-1:0]    sec_code;      // bit i = chip i, 1 = minus
    logic [EpochPeriodsWidth-1:0] epoch_periods; // code periods per epoch, >= 1
    logic                        loop_closed;   // hold each epoch for its loop update
  } chan_cfg_t;

  // Channel start values: where the channel's NCOs stand at its start sample.
  typedef struct packed {
    sample_idx_t                 start_idx;     // absolute band sample index of the start
    logic [CodeChipWidth-1:0]    code_chip;     // code chip at start_idx
    logic [CodeFracWidth-1:0]    code_frac;
    logic [SecIdxWidth-1:0]      sec_idx;       // secondary-code chip at start_idx
    logic [EpochPeriodsWidth-1:0] period_idx;   // code period within the epoch at start_idx
    logic [CarrPhaseWidth-1:0]   carr_phase;    // carrier phase at start_idx
  } chan_start_t;

  // Shadow bank: NCO words and finger selection, applied only at the channel's epoch
  // boundaries as doc/architecture.rst, "Timing contract", states.
  typedef struct packed {
    logic [CodeRateWidth-1:0]    code_rate;     // chips per sample x 2^32
    logic [CarrRateWidth-1:0]    carr_rate;     // carrier cycles per sample x 2^32, signed
    logic [ProfileWidth-1:0]     profile;       // finger-function profile index
    logic [TapSpacingWidth-1:0]  tap_spacing;   // delay-line tap spacing - 1 (samples)
  } chan_shadow_t;

  // Host channel commands (register CHAN_CMD operation codes).
  typedef enum logic [3:0] {
    ChanCmdNone   = 4'd0,
    ChanCmdStart  = 4'd1,
    ChanCmdStop   = 4'd2,
    ChanCmdShadow = 4'd3,
    ChanCmdRead   = 4'd4,
    // START issued by the acquisition handover: also refused unless the channel's handover
    // pool bit is set when the scheduler checks the command (doc/units/acq.rst).
    ChanCmdHandover = 4'd5
  } chan_cmd_op_e;

  // Run generation of a channel: incremented by every accepted START (host or handover);
  // epoch outputs, loop updates and epoch records carry it, and a loop update of another
  // generation is never applied (doc/architecture.rst, "Timing contract").
  localparam int unsigned ChanGenWidth = 4;
  typedef logic [ChanGenWidth-1:0] chan_gen_t;

  // Operations of the channel state RAM command port.
  typedef enum logic [1:0] {
    ChanRamStart  = 2'd0,  // write configuration, start values and host shadow; mark fresh
    ChanRamShadow = 2'd1,  // write host shadow and mark it pending
    ChanRamRead   = 2'd2   // read back the channel's context summary
  } chan_ram_op_e;

  // Per-channel run state reported to the host.
  typedef enum logic [2:0] {
    ChanIdle     = 3'd0,  // stopped, configuration writable
    ChanStarting = 3'd1,  // enabled, waiting for its first slot
    ChanRunning  = 3'd2,
    ChanOverrun  = 3'd3,  // stopped: the writer lapped the channel's read pointer
    ChanCfgError = 3'd4,  // refused at start: illegal configuration
    ChanQuiesced = 3'd5   // stopped by a quiesce (power control park stop)
  } chan_state_e;

  // Epoch-record status flags (doc/formats.rst, "Epoch record").
  typedef struct packed {
    logic [7:0] reserved;
    logic       late_update;   // the loop update for this epoch's opening boundary was late
    logic       partial;       // the epoch began at the channel start, not at a boundary
    logic       acc_overflow;  // a finger accumulator saturated in this epoch
    logic       overrun;       // the channel stopped in this epoch on buffer overrun
    logic       shadow_host;   // a host shadow commit took effect at this epoch's start
    logic       shadow_loop;   // a loop-engine update took effect at this epoch's start
    logic [1:0] reserved_low;
  } epoch_flags_t;

  // -------------------------------------------------------------------------------------------
  // Lock, C/N0, bit-sync and symbol results (lock unit -> loop engine -> epoch record)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned Cn0Width = 16;      // C/N0 estimate, dB-Hz x 2^8, unsigned
  localparam int unsigned SymSoftWidth = 16;  // soft value of a data symbol, signed

  // Lock status of a channel after an epoch: the epoch record's lock byte (doc/formats.rst,
  // "Epoch record"; meanings in doc/units/lock.rst).
  typedef struct packed {
    logic [1:0] reserved;
    logic       false_lock;  // a false frequency lock was detected (until corrected)
    logic       bit_sync;    // the channel's symbol boundary is known
    logic       cn0_valid;   // cn0 holds an estimate
    logic       code_lock;   // C/N0 at or above the code-lock threshold
    logic       pess_lock;   // pessimistic phase lock
    logic       opt_lock;    // optimistic phase lock
  } lock_status_t;

  // Results of one epoch of one channel. The lock unit computes them from the epoch's
  // accumulators; the loop engine reads status, sym_end, fll_corr and carr_corr for the same
  // epoch and passes everything but carr_corr into the epoch record.
  typedef struct packed {
    lock_status_t                    status;
    logic [Cn0Width-1:0]             cn0;        // valid when status.cn0_valid
    logic                            sym_end;    // a symbol boundary falls at this epoch's end
    logic                            sym_valid;  // sym_bit and sym_soft hold the symbol ended
    logic                            sym_bit;    // hard decision of that symbol: 1 = negative
    logic signed [SymSoftWidth-1:0]  sym_soft;   // soft value of that symbol
    logic                            fll_corr;   // apply carr_corr to the carrier loop now
    logic signed [CarrRateWidth-1:0] carr_corr;  // carrier-rate correction, NCO-word units
  } lock_info_t;

  // -------------------------------------------------------------------------------------------
  // Register bus (core-clock side of the AXI4-Lite crossing)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AxilAddrWidth = 20;  // 1 MiB register window
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned RegAddrWidth = AxilAddrWidth;

  typedef struct packed {
    logic [RegAddrWidth-1:0] addr;   // byte address, 32-bit aligned
    logic                    write;
    logic [31:0]             wdata;
    logic [3:0]              wstrb;
  } reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        error;  // unmapped address or refused access: SLVERR on the bus
  } reg_rsp_t;

  // -------------------------------------------------------------------------------------------
  // AXI4 manager
  // -------------------------------------------------------------------------------------------
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiIdWidth = 2;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // -------------------------------------------------------------------------------------------
  // Record types (first byte of every record written to memory)
  // -------------------------------------------------------------------------------------------
  typedef enum logic [7:0] {
    RecEpoch    = 8'h01,
    RecCorrMap  = 8'h02,
    RecSnapshot = 8'h03,
    RecJobDone  = 8'h04
  } rec_type_e;

  localparam int unsigned RingEpoch = 0;
  localparam int unsigned RingCorrMap = 1;
  localparam int unsigned RingSnapshot = 2;

endpackage
