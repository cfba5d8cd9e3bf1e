// Group-correlator acquisition definitions: the job descriptor and record layouts in system
// memory, the compact descriptor the unit keeps, job statuses, the register window offsets and
// the sizes that follow from the configuration. The numbers are those of the acquisition unit's
// specification and of the data formats (sections Acquisition job descriptor, Correlation-map
// record, Job-done record).
//
// Memory layouts are little-endian bit streams: beat k of a descriptor or record is bits
// [128k +: 128], and a packed struct below lists its fields from the most significant bit down,
// so that a beat struct cast from the 128-bit AXI data word has every field at the bit position
// the data formats give.
package acg_acq_pkg;

  // -------------------------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------------------------
  localparam int unsigned BeatBits = acg_pkg::AxiDataWidth;  // 128
  localparam int unsigned DescBeats = 8;  // descriptor: 128 bytes
  localparam int unsigned DescBytes = DescBeats * BeatBits / 8;
  localparam int unsigned CodeDescMax = 4;  // code descriptions in a descriptor
  localparam int unsigned QueueDepth = 4;  // fetched descriptors waiting for dispatch
  localparam int unsigned JobContexts = 3;  // jobs held from dispatch to job-done record
  localparam int unsigned CodeBufs = 2;  // code-RAM buffers of the front end
  localparam int unsigned NumTemplates = 4;  // handover templates
  localparam int unsigned JobRecBeats = 11;  // job-done record
  localparam int unsigned PeakCount = 8;  // peak list entries
  localparam int unsigned CodeLenMinAcq = 32;  // shortest acquisition code
  localparam int unsigned RingSizeMax = 12;  // log2 of the most descriptor slots
  localparam int unsigned CohWidth = 24;  // coherent I or Q, saturating
  localparam int unsigned AmpWidth = 25;  // alpha-max-plus-beta-min norm of a coherent value
  localparam int unsigned NcohWidth = 32;  // non-coherent sum, saturating
  localparam int unsigned MapWidth = 16;  // one map value component
  localparam int unsigned CountWidth = 16;  // ncoh, ncnc, phase count
  localparam int unsigned ThrWidth = 16;  // detection threshold, 12.4 fixed point
  localparam int unsigned ThrFracBits = 4;
  localparam int unsigned QthrWidth = 16;  // requantizer threshold
  localparam int unsigned MapShiftWidth = 5;

  // Hypotheses per dump step, dump steps per address, and the memory shapes.
  function automatic int unsigned amp_units(acg_pkg::acg_cfg_t cfg);
    return (cfg.gc_sections * cfg.doppler_bins < 16) ? cfg.gc_sections * cfg.doppler_bins : 16;
  endfunction

  function automatic int unsigned dump_steps(acg_pkg::acg_cfg_t cfg);
    return cfg.gc_sections * cfg.doppler_bins / amp_units(cfg);
  endfunction

  // Partial-correlation width: |Z| <= 3 T, signed.
  function automatic int unsigned zwidth(acg_pkg::acg_cfg_t cfg);
    return $clog2(3 * cfg.gc_taps + 1) + 1;
  endfunction

  // Mixed-value width: |M| <= 9 T, signed.
  function automatic int unsigned mwidth(acg_pkg::acg_cfg_t cfg);
    return $clog2(9 * cfg.gc_taps + 1) + 1;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Job contexts: a vector over the contexts, the index of one, and their age matrix
  // -------------------------------------------------------------------------------------------
  localparam int unsigned CtxIdxWidth = $clog2(JobContexts);

  typedef logic [JobContexts-1:0] ctx_vec_t;
  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;
  // older[i][j]: the job in context i was dispatched before the job in context j (meaningful
  // for two contexts that both hold a job).
  typedef ctx_vec_t [JobContexts-1:0] ctx_age_t;

  // The context of `set` whose job is the oldest (one-hot, 0 for an empty set).
  function automatic ctx_vec_t ctx_oldest(ctx_vec_t set, ctx_age_t older);
    ctx_vec_t pick;
    for (int unsigned i = 0; i < JobContexts; i++) begin
      pick[i] = set[i];
      for (int unsigned j = 0; j < JobContexts; j++) begin
        if ((j != i) && set[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  // The contexts whose job is older than the one in context c.
  function automatic ctx_vec_t ctx_older_than(int unsigned c, ctx_age_t older);
    ctx_vec_t vec;
    for (int unsigned j = 0; j < JobContexts; j++) begin
      vec[j] = (j != c) && older[j][c];
    end
    return vec;
  endfunction

  // Index of a one-hot context vector (0 for none).
  function automatic ctx_idx_t ctx_index(ctx_vec_t onehot);
    ctx_idx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < JobContexts; i++) begin
      idx |= onehot[i] ? CtxIdxWidth'(i) : '0;
    end
    return idx;
  endfunction

  // The lowest set bit of a context vector (one-hot, 0 for none).
  function automatic ctx_vec_t ctx_lowest(ctx_vec_t set);
    ctx_vec_t pick;
    logic     taken;
    pick  = '0;
    taken = 1'b0;
    for (int unsigned i = 0; i < JobContexts; i++) begin
      pick[i] = set[i] && !taken;
      taken   = taken || set[i];
    end
    return pick;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Encodings
  // -------------------------------------------------------------------------------------------
  // Correlator rate: band samples per correlator sample A = 4 >> rate.
  typedef enum logic [1:0] {
    AcqRate1x = 2'd0,  // A = 4
    AcqRate2x = 2'd1,  // A = 2
    AcqRate4x = 2'd2   // A = 1
  } acq_rate_e;

  typedef enum logic [0:0] {
    AcqStartAbs    = 1'b0,  // n0 = start_idx
    AcqStartBehind = 1'b1   // n0 = wr_idx - start_idx at dispatch
  } acq_start_mode_e;

  typedef enum logic [7:0] {
    AcqDone         = 8'd0,   // no detection
    AcqDetected     = 8'd1,   // a detection in a job without handover
    AcqHandedOver   = 8'd2,   // confirmed and handed over
    AcqNotConfirmed = 8'd3,
    AcqNoChannel    = 8'd4,
    AcqNoBoundary   = 8'd5,
    AcqOverrun      = 8'd6,
    AcqBandStopped  = 8'd7,
    AcqStartInvalid = 8'd8,
    AcqReadError    = 8'd9,
    AcqHoCfgError   = 8'd10,  // the scheduler put the handed-over channel in ChanCfgError
    AcqBadRate      = 8'd16,
    AcqBadMode      = 8'd17,
    AcqBadBand      = 8'd18,
    AcqBadCount     = 8'd19,
    AcqBadRange     = 8'd20,
    AcqBadCode      = 8'd21
  } acq_status_e;

  typedef enum logic [7:0] {
    MapFmtAmplitude = 8'd0,  // 16-bit final non-coherent amplitudes
    MapFmtComplex   = 8'd1   // 16-bit I (low half) and Q: one interval's coherent values
  } map_fmt_e;

  localparam logic [15:0] MapIntervalFinal = 16'hFFFF;  // map record of the final map
  localparam logic [15:0] NoChannel = 16'hFFFF;  // job-done record: no handover

  // -------------------------------------------------------------------------------------------
  // Descriptor (data formats, section Acquisition job descriptor)
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [QthrWidth-1:0]     qthr;         // [127:112] requantizer magnitude threshold
    logic [ThrWidth-1:0]      thr;          // [111:96]  detection threshold, 12.4
    logic [CountWidth-1:0]    phase_count;  // [95:80]   hypotheses entering the peak list
    logic [CountWidth-1:0]    ncnc;         // [79:64]   non-coherent intervals
    logic [CountWidth-1:0]    ncoh;         // [63:48]   blocks per coherent interval
    logic [10:0]              rsvd_37;      // [47:37]
    logic [MapShiftWidth-1:0] map_shift;    // [36:32]   map values right shift
    logic [6:0]               rsvd_25;      // [31:25]
    acq_start_mode_e          start_mode;   // [24]
    logic                     rsvd_23;      // [23]
    logic                     handover;     // [22]      confirm and hand over
    logic                     bypass;       // [21]      complex coherent dumps only
    logic                     map_dump;     // [20]      final map to the map ring
    logic [1:0]               groups;       // [19:18]   log2 of the code count G
    acq_rate_e                rate;         // [17:16]
    logic [2:0]               rsvd_13;      // [15:13]
    logic                     band;         // [12]
    logic                     rsvd_11;      // [11]
    logic [2:0]               prio;         // [10:8]    priority, 7 highest
    logic [7:0]               tag;          // [7:0]
  } desc_beat0_t;

  typedef struct packed {
    logic [31:0]          dopp_step;    // [127:96]  bin spacing, carrier-rate word
    logic [31:0]          dopp_centre;  // [95:64]   centre carrier-rate word (with IF)
    logic [15:0]          rsvd_48;      // [63:48]
    acg_pkg::sample_idx_t start_idx;    // [47:0]
  } desc_beat1_t;

  typedef struct packed {
    logic [31:0]                       rsvd_96;    // [127:96]
    logic [acg_pkg::CodeFracWidth-1:0] rho_frac;   // [95:64]  replica phase at m = 0
    logic [17:0]                       rsvd_46;    // [63:46]
    logic [acg_pkg::CodeChipWidth-1:0] rho_chip;   // [45:32]
    logic [acg_pkg::CodeRateWidth-1:0] code_rate;  // [31:0]   chips per band sample x 2^32
  } desc_beat2_t;

  // Code description: LFSR fields, or the memory-code address in [103:64] for code_src = 1.
  typedef struct packed {
    logic [17:0]                       rsvd_110;    // [127:110]
    logic [acg_pkg::LfsrMaxStages-1:0] b_init;      // [109:96]
    logic [acg_pkg::LfsrMaxStages-1:0] b_taps;      // [95:82]
    logic [3:0]                        b_len;       // [81:78]
    logic [acg_pkg::CodeChipWidth-1:0] a_short;     // [77:64]
    logic [acg_pkg::LfsrMaxStages-1:0] a_init;      // [63:50]
    logic [acg_pkg::LfsrMaxStages-1:0] a_taps;      // [49:36]
    logic [3:0]                        a_len;       // [35:32]
    logic [1:0]                        rsvd_30;     // [31:30]
    logic [acg_pkg::CodeChipWidth-1:0] code_len;    // [29:16]
    logic [6:0]                        rsvd_9;      // [15:9]
    logic [4:0]                        mcode_slot;  // [8:4]   tracking slot (handover)
    logic [1:0]                        templ;       // [3:2]   handover template
    logic                              boc_en;      // [1]
    acg_pkg::code_src_e                code_src;    // [0]
  } code_desc_t;

  // The memory-code address overlays the LFSR fields of a code description.
  function automatic logic [acg_pkg::AxiAddrWidth-1:0] code_mcode_addr(code_desc_t code);
    logic [BeatBits-1:0] bits;
    bits = BeatBits'(code);
    return bits[103:64];
  endfunction

  typedef struct packed {
    logic [BeatBits-1:0]          rsvd_beat7;  // beat 7
    code_desc_t [CodeDescMax-1:0] code;        // beats 3..6: code[g] is beat 3 + g
    desc_beat2_t                  b2;
    desc_beat1_t                  b1;
    desc_beat0_t                  b0;
  } acq_desc_t;

  // -------------------------------------------------------------------------------------------
  // The descriptor as the job queue and the job contexts keep it: every field that the checks,
  // the dwells, the code load and the handover read, without the reserved fields and beat 7.
  // The field names are those of the memory layout.
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [QthrWidth-1:0]     qthr;
    logic [ThrWidth-1:0]      thr;
    logic [CountWidth-1:0]    phase_count;
    logic [CountWidth-1:0]    ncnc;
    logic [CountWidth-1:0]    ncoh;
    logic [MapShiftWidth-1:0] map_shift;
    acq_start_mode_e          start_mode;
    logic                     handover;
    logic                     bypass;
    logic                     map_dump;
    logic [1:0]               groups;
    acq_rate_e                rate;
    logic                     band;
    logic [2:0]               prio;
    logic [7:0]               tag;
  } job_beat0_fields_t;

  typedef struct packed {
    logic [31:0]          dopp_step;
    logic [31:0]          dopp_centre;
    acg_pkg::sample_idx_t start_idx;
  } job_beat1_fields_t;

  typedef struct packed {
    logic [acg_pkg::CodeFracWidth-1:0] rho_frac;
    logic [acg_pkg::CodeChipWidth-1:0] rho_chip;
    logic [acg_pkg::CodeRateWidth-1:0] code_rate;
  } job_beat2_fields_t;

  // A code description without its reserved fields; the memory-code address still overlays
  // the LFSR fields.
  typedef struct packed {
    logic [acg_pkg::LfsrMaxStages-1:0] b_init;
    logic [acg_pkg::LfsrMaxStages-1:0] b_taps;
    logic [3:0]                        b_len;
    logic [acg_pkg::CodeChipWidth-1:0] a_short;
    logic [acg_pkg::LfsrMaxStages-1:0] a_init;
    logic [acg_pkg::LfsrMaxStages-1:0] a_taps;
    logic [3:0]                        a_len;
    logic [acg_pkg::CodeChipWidth-1:0] code_len;
    logic [4:0]                        mcode_slot;
    logic [1:0]                        templ;
    logic                              boc_en;
    acg_pkg::code_src_e                code_src;
  } job_code_t;

  typedef struct packed {
    job_code_t [CodeDescMax-1:0] code;
    job_beat2_fields_t           b2;
    job_beat1_fields_t           b1;
    job_beat0_fields_t           b0;
  } job_desc_t;

  // The kept fields of beats 0 to 2 are in the order of the memory layout, so that each is the
  // beat's runs of used bits (bit positions as in the beat structs above).
  function automatic job_beat0_fields_t job_beat0_fields(desc_beat0_t b);
    logic [BeatBits-1:0] bits;
    bits = BeatBits'(b);
    return job_beat0_fields_t'({
      bits[127:48], bits[36:32], bits[24], bits[22:16], bits[12], bits[10:0]
    });
  endfunction

  function automatic job_beat1_fields_t job_beat1_fields(desc_beat1_t b);
    logic [BeatBits-1:0] bits;
    bits = BeatBits'(b);
    return job_beat1_fields_t'({bits[127:64], bits[47:0]});
  endfunction

  function automatic job_beat2_fields_t job_beat2_fields(desc_beat2_t b);
    logic [BeatBits-1:0] bits;
    bits = BeatBits'(b);
    return job_beat2_fields_t'({bits[95:64], bits[45:0]});
  endfunction

  // job_code_t keeps the fields in the order of the memory layout, which holds them in three
  // runs of bits: the LFSR fields [109:32], code_len [29:16] and mcode_slot .. code_src [8:0].
  localparam int unsigned JobCodeBits = 101;

  function automatic job_code_t job_code(code_desc_t c);
    logic [BeatBits-1:0] bits;
    bits = BeatBits'(c);
    return job_code_t'({bits[109:32], bits[29:16], bits[8:0]});
  endfunction

  // The code description in its memory layout, reserved fields 0.
  function automatic code_desc_t code_desc(job_code_t f);
    logic [JobCodeBits-1:0] bits;
    bits = JobCodeBits'(f);
    return code_desc_t'({18'd0, bits[100:23], 2'd0, bits[22:9], 7'd0, bits[8:0]});
  endfunction

  // -------------------------------------------------------------------------------------------
  // One dwell as the control hands it to the correlator front end (and the front end passes it
  // with the dwell's first partial correlation to the integrator): the acquisition unit's
  // specification, section Microarchitecture. Arrays are indexed by code group g; groups beyond
  // G are unused.
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                                               confirm;      // confirmation dwell
    logic                                               code_buf;     // code-RAM buffer 0 or 1
    acg_pkg::sample_idx_t                               n0;           // absolute start index
    logic [CodeDescMax-1:0][acg_pkg::CodeChipWidth-1:0] code_len;
    logic [CodeDescMax-1:0]                             boc_en;
    logic [CodeDescMax-1:0][acg_pkg::CodeChipWidth-1:0] rho_chip;     // replica phase, m = 0
    logic [CodeDescMax-1:0][acg_pkg::CodeFracWidth-1:0] rho_frac;
    logic [acg_pkg::CodeRateWidth-1:0]                  code_rate;    // per band sample
    logic [31:0]                                        dopp_centre;  // per band sample
    logic [31:0]                                        dopp_step;    // per band sample
    logic [QthrWidth-1:0]                               qthr;
    logic [CountWidth-1:0]                              phase_count;
    logic [CountWidth-1:0]                              ncnc;
    logic [CountWidth-1:0]                              ncoh;
    logic [MapShiftWidth-1:0]                           map_shift;
    logic                                               map_dump;
    logic                                               bypass;
    logic [1:0]                                         groups;       // log2 G
    acq_rate_e                                          rate;
    logic                                               band;
    logic [7:0]                                         tag;
  } acq_job_t;

  // Outcome of a dwell on the front end's side.
  typedef enum logic [1:0] {
    DwellOk          = 2'd0,  // every sample read with SbufOk
    DwellOverrun     = 2'd1,  // a group came back SbufOverrun
    DwellBandStopped = 2'd2   // SbufDisabled, or SbufNotWritten for an announced group
  } dwell_status_e;

  // -------------------------------------------------------------------------------------------
  // Handover template (registers ACQ_TEMPLATE[t])
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [acg_pkg::SecCodeMaxLen-1:0]     sec_code;
    logic [acg_pkg::SecIdxWidth:0]         sec_len;
    logic [1:0]                            tap_spacing;
    logic [2:0]                            profile;
    logic                                  loop_closed;
    logic [acg_pkg::EpochPeriodsWidth-1:0] epoch_periods;
  } ho_template_t;

  // -------------------------------------------------------------------------------------------
  // Records on the correlation-map ring (data formats, sections Correlation-map record and
  // Job-done record)
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [11:0]          rsvd_116;   // [127:116]
    acq_rate_e            rate;       // [115:114]
    logic [1:0]           groups;     // [113:112]
    acg_pkg::sample_idx_t start_idx;  // [111:64]  n0 of the dwell
    logic [15:0]          count;      // [63:48]   values in the record (S T)
    logic [15:0]          interval;   // [47:32]   interval q, or MapIntervalFinal
    map_fmt_e             fmt;        // [31:24]
    logic [7:0]           index;      // [23:16]   record r: addresses r T/B .. (r+1) T/B - 1
    logic [7:0]           tag;        // [15:8]
    acg_pkg::rec_type_e   rec_type;   // [7:0]     RecCorrMap
  } map_header_t;

  typedef struct packed {
    logic [15:0]          rsvd_112;     // [127:112]
    acg_pkg::sample_idx_t start_idx;    // [111:64]  n0 of the detection dwell
    logic [7:0]           rsvd_56;      // [63:56]
    logic [4:0]           rsvd_51;      // [55:51]
    logic                 handed_over;  // [50]
    logic                 confirmed;    // [49]
    logic                 detected;     // [48]
    logic [15:0]          ho_chan;      // [47:32]   handover channel or NoChannel
    logic [7:0]           peaks;        // [31:24]   valid peak entries, 0..8
    acq_status_e          status;       // [23:16]
    logic [7:0]           tag;          // [15:8]
    acg_pkg::rec_type_e   rec_type;     // [7:0]     RecJobDone
  } job_beat0_t;

  typedef struct packed {
    logic [31:0] conf_floor;  // [127:96]  noise floor of the confirmation dwell, 0 if none
    logic [31:0] job_cycles;  // [95:64]   job cycles (busy-fraction denominator)
    logic [31:0] mac_cycles;  // [63:32]   correlator running cycles of the job
    logic [31:0] floor;       // [31:0]    noise floor F of the detection dwell
  } job_beat1_t;

  typedef struct packed {
    logic [63:0]          rsvd_64;  // [127:64]
    logic [NcohWidth-1:0] amp;      // [63:32]   N
    logic [7:0]           code;     // [31:24]   g
    logic [7:0]           bin;      // [23:16]   b
    logic [15:0]          hyp;      // [15:0]    h
  } peak_rec_t;

  typedef struct packed {
    logic [15:0]          rsvd_112;  // [127:112]
    acg_pkg::sample_idx_t ho_start;  // [111:64]  handover start index (0 without handover)
    logic [NcohWidth-1:0] amp;       // [63:32]   confirmation peak 0
    logic [7:0]           code;      // [31:24]
    logic [7:0]           bin;       // [23:16]
    logic [15:0]          hyp;       // [15:0]
  } job_beat10_t;

  // -------------------------------------------------------------------------------------------
  // Register window 0x0C000 (register map, section Acquisition)
  // -------------------------------------------------------------------------------------------
  localparam logic [19:0] WinBase = 20'h0C000;
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegBaseLo = 12'h008;
  localparam logic [11:0] RegBaseHi = 12'h00C;
  localparam logic [11:0] RegSize = 12'h010;
  localparam logic [11:0] RegHead = 12'h014;
  localparam logic [11:0] RegTail = 12'h018;
  localparam logic [11:0] RegErrAddrLo = 12'h01C;
  localparam logic [11:0] RegErrAddrHi = 12'h020;
  localparam logic [11:0] RegErrResp = 12'h024;
  localparam logic [11:0] RegJobsDone = 12'h028;
  localparam logic [11:0] RegJobsRefused = 12'h02C;
  localparam logic [11:0] RegCycJob = 12'h030;
  localparam logic [11:0] RegCycMac = 12'h034;
  localparam logic [11:0] RegLast = 12'h038;
  localparam logic [11:0] RegHoLatency = 12'h03C;
  localparam logic [11:0] RegHoPool = 12'h040;  // + 4 w
  localparam logic [11:0] RegTemplate = 12'h080;  // + 0x20 t + 4 k
  localparam logic [11:0] RegCfg = 12'h100;

endpackage
