// Snapshot capture definitions: sizes, statuses, register window offsets and the record header
// and trailer layouts of the snapshot unit's specification and of the data formats (section
// Snapshot record).
//
// A packed struct below lists its fields from the most significant bit down, so that a beat
// struct cast to the 128-bit ring beat puts every field at the bit position the data formats
// give.
package acg_snap_pkg;

  // -------------------------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------------------------
  localparam int unsigned BeatBits = acg_pkg::AxiDataWidth;  // 128
  localparam int unsigned BeatSamples = 8;  // samples per data beat, 16 bits each
  localparam int unsigned ByteBits = 8;  // one component in a data beat
  localparam int unsigned RecBeatsMax = 254;  // data beats of a full record
  localparam int unsigned RecSamples = RecBeatsMax * BeatSamples;  // 2,032
  localparam int unsigned RecSlotBeats = RecBeatsMax + 2;  // header, data, trailer: one slot
  localparam int unsigned BurstGroups = 64;  // groups per read burst at most
  localparam int unsigned SettleSamples = 256;  // strobe mode: wr_idx before the tag is used
  localparam int unsigned LenWidth = 32;  // SNAP_LEN
  localparam int unsigned OffsetWidth = 32;  // SNAP_OFFSET, signed
  localparam int unsigned RecIdxWidth = 32;  // record index in the header
  localparam int unsigned AnnWidth = 16;  // samples announced in the header
  localparam int unsigned RecBeatWidth = 8;  // data beats of one record, 0..254
  localparam int unsigned DecimWidth = 6;  // decimation factor D, 1..40
  localparam int unsigned SeqWidth = 8;  // snapshot sequence number
  localparam int unsigned OutstandingMax = 3;  // bursts requested and not ended
  localparam logic [ByteBits-1:0] LostMarker = 8'h80;  // -128: never a stored component

  typedef logic [SeqWidth-1:0] seq_t;

  // -------------------------------------------------------------------------------------------
  // Statuses (SNAP_STATUS[11:8], trailer bits [3:0])
  // -------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SnapOk            = 4'd0,  // every sample delivered
    SnapOverrun       = 4'd1,  // the writer overtook the snapshot
    SnapBandStopped   = 4'd2,  // the band stopped or restarted
    SnapAborted       = 4'd3,  // ABORT written
    SnapRefusedOld    = 4'd4,  // start below the overrun limit
    SnapRefusedBefore = 4'd5,  // strobe before the stream, or negative start
    SnapRefusedBand   = 4'd6,  // band absent or not running
    SnapRefusedLen    = 4'd7   // length 0 or not a multiple of 8
  } snap_status_e;

  // Start modes (SNAP_CFG[4]).
  typedef enum logic [0:0] {
    SnapModeIndex  = 1'b0,  // absolute start index SNAP_START
    SnapModeStrobe = 1'b1   // time-capture strobe plus SNAP_OFFSET
  } snap_mode_e;

  // Sample format code of the header.
  localparam logic [3:0] FmtInt8 = 4'd0;  // interleaved signed bytes I, Q

  // What a snapshot asks for, copied from the registers at the ARM.
  typedef struct packed {
    logic [0:0]                    band;
    snap_mode_e                    mode;
    logic [LenWidth-1:0]           len;     // samples
    acg_pkg::sample_idx_t          start;   // absolute mode
    logic signed [OffsetWidth-1:0] offset;  // strobe mode
  } snap_req_t;

  // How a snapshot ended, for the status registers.
  typedef struct packed {
    snap_status_e         status;
    logic                 resolved;  // n0 known (SNAP_FIRST takes first)
    acg_pkg::sample_idx_t first;
  } snap_end_t;

  // -------------------------------------------------------------------------------------------
  // Record layouts (data formats, Snapshot record)
  // -------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AnnWidth-1:0]    announced;  // [127:112] samples announced A
    acg_pkg::sample_idx_t   first;      // [111:64] first sample index of the record
    logic [RecIdxWidth-1:0] rec_idx;    // [63:32] record index r
    logic [3:0]             fmt;        // [31:28] sample format
    logic [3:0]             comp_bits;  // [27:24] stored bits per component
    seq_t                   seq;        // [23:16] sequence number
    logic [7:0]             band;       // [15:8]
    acg_pkg::rec_type_e     rec_type;   // [7:0] RecSnapshot
  } snap_header_t;

  typedef struct packed {
    logic [7:0]           reserved_hi;   // [127:120]
    seq_t                 seq;           // [119:112]
    acg_pkg::sample_idx_t next_idx;      // [111:64] index after the last delivered sample
    logic [31:0]          total;         // [63:32] samples delivered up to this record's end
    logic [15:0]          delivered;     // [31:16] samples delivered in this record
    logic [6:0]           reserved_mid;  // [15:9]
    logic                 last;          // [8] last record of the snapshot
    logic [3:0]           reserved_lo;   // [7:4]
    snap_status_e         status;        // [3:0]
  } snap_trailer_t;

  // -------------------------------------------------------------------------------------------
  // Register window 0x0D000
  // -------------------------------------------------------------------------------------------
  localparam logic [11:0] RegCmd = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCfg = 12'h008;
  localparam logic [11:0] RegLen = 12'h00C;
  localparam logic [11:0] RegStartLo = 12'h010;
  localparam logic [11:0] RegStartHi = 12'h014;
  localparam logic [11:0] RegOffset = 12'h018;
  localparam logic [11:0] RegFirstLo = 12'h020;
  localparam logic [11:0] RegFirstHi = 12'h024;
  localparam logic [11:0] RegDelivered = 12'h028;
  localparam logic [11:0] RegInfo = 12'h02C;

  // SNAP_CMD bits
  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdAbort = 1;
  // SNAP_CFG bits
  localparam int unsigned CfgBand = 0;
  localparam int unsigned CfgMode = 4;
  // SNAP_STATUS bits
  localparam int unsigned StBusy = 0;
  localparam int unsigned StWaiting = 1;
  localparam int unsigned StDone = 2;
  localparam int unsigned StLost = 3;
  localparam int unsigned StRefused = 4;
  localparam int unsigned StBandStop = 5;
  localparam int unsigned StAborted = 6;
  localparam int unsigned StCodeLsb = 8;
  localparam int unsigned StSeqLsb = 16;

endpackage
