// Results DMA definitions: ring geometry, queue and crossing depths, the ring register window,
// and the internal command and response words of the write and read paths.
//
// The ring, record and register contract is doc/formats.rst ("Rings and ring indices") and
// doc/interfaces.rst ("Results DMA"); the choices made here are explained in doc/units/dma.rst.
package acg_dma_pkg;

  // -------------------------------------------------------------------------------------------
  // Rings and AXI IDs
  // -------------------------------------------------------------------------------------------
  localparam int unsigned NumRings = 3;  // epoch records, correlation maps, snapshots
  localparam logic [acg_pkg::AxiIdWidth-1:0] ReadId = 2'd3;  // descriptor reads

  localparam int unsigned SlotIdxWidth = 32;  // RING_WR and RING_RD count slots modulo 2^32
  localparam int unsigned SizeCodeWidth = 5;  // log2 of the slot count, 1..16
  localparam int unsigned SizeCodeMin = 1;
  localparam int unsigned SizeCodeMax = 16;
  localparam int unsigned CoalCountWidth = 16;  // RING_CTRL coalescing count
  localparam int unsigned TimeoutWidth = 32;  // RING_TIMEOUT, core cycles
  localparam int unsigned RingAlignBits = 12;  // ring base aligned to 4 KiB

  // -------------------------------------------------------------------------------------------
  // Bursts: INCR, full 16-byte beats, up to 16 beats, never across 4 KiB
  // -------------------------------------------------------------------------------------------
  localparam int unsigned BeatAddrBits = 4;  // log2 of the beat size in bytes
  localparam int unsigned BurstBeatsMax = 16;
  localparam int unsigned BurstLenWidth = 4;  // AxLEN code 0..15 (beats - 1)
  localparam int unsigned BurstCntWidth = 5;  // beat counts 0..31 (limits saturate at 17)
  localparam int unsigned PageBeats = 256;  // beats in a 4 KiB page
  localparam int unsigned PageBeatBits = 8;
  localparam logic [2:0] AxiSizeBeat = 3'd4;  // AxSIZE: 16 bytes
  localparam logic [3:0] AxiCacheNormal = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [2:0] AxiProtNonSecure = 3'b010;  // unprivileged, Non-secure, data access

  // -------------------------------------------------------------------------------------------
  // Slot sizes in beats, fixed per ring type
  // -------------------------------------------------------------------------------------------
  // Epoch record: four header beats and two fingers per beat.
  function automatic int unsigned epoch_slot_beats(int unsigned num_fingers);
    return 4 + num_fingers / 2;
  endfunction

  // Correlation map: a header beat and, in the widest format (complex, 32 bits per hypothesis),
  // one hypothesis per tap of every section.
  function automatic int unsigned map_slot_beats(int unsigned gc_sections, int unsigned gc_taps);
    return 1 + (gc_sections * gc_taps) / 4;
  endfunction

  // Snapshot: one 4 KiB page, the header beat included.
  localparam int unsigned SnapSlotBeats = 256;

  // -------------------------------------------------------------------------------------------
  // Queue, tracker and crossing depths
  // -------------------------------------------------------------------------------------------
  localparam int unsigned EpochQueueBeats = 64;  // epoch ring queue: eight handset records
  // 64 beats of 128 bits: 8,192 bits, which the RAM mapping puts into macros (4,096 bits would
  // stay in flops).
  localparam int unsigned MapQueueBeats = 64;  // correlation-map ring queue
  localparam int unsigned SnapQueueBeats = 64;  // snapshot ring queue
  localparam int unsigned RecLenDepth = 4;  // complete variable-length records queued
  // Write bursts in flight: Cfg.dma_ring_bursts per ring, NumRings times that in all.
  localparam int unsigned RingBurstsLimit = 64;  // largest Cfg.dma_ring_bursts
  localparam int unsigned AwCdcDepth = 4;  // core -> bus burst commands
  localparam int unsigned WCdcDepth = 16;  // core -> bus write beats
  localparam int unsigned BCdcDepth = 4;  // bus -> core write responses
  localparam int unsigned ArCdcDepth = 4;  // core -> bus read requests
  localparam int unsigned RCdcDepth = 16;  // bus -> core read beats
  localparam int unsigned RdErrCdcDepth = 4;  // bus -> core read-burst errors
  localparam int unsigned WBufBeats = 32;  // bus-side write buffer: two whole bursts
  localparam int unsigned RdBurstsMax = 4;  // read bursts in flight
  localparam int unsigned RdReqsMax = 255;  // read requests outstanding at the core side

  // -------------------------------------------------------------------------------------------
  // Ring register window (0x40 bytes per ring; word index = offset / 4)
  // -------------------------------------------------------------------------------------------
  localparam int unsigned RingRegWidth = 4;
  localparam int unsigned NumRingRegs = 11;
  localparam int unsigned RingStrideBits = 6;  // 0x40 per ring

  typedef enum logic [RingRegWidth-1:0] {
    RegBaseLo    = 4'd0,  // RING_BASE_LO, RW
    RegBaseHi    = 4'd1,  // RING_BASE_HI, RW
    RegCtrl      = 4'd2,  // RING_CTRL, RW
    RegTimeout   = 4'd3,  // RING_TIMEOUT, RW
    RegWr        = 4'd4,  // RING_WR, RO
    RegRd        = 4'd5,  // RING_RD, RW
    RegStatus    = 4'd6,  // RING_STATUS, RO / W1C
    RegErrAddrLo = 4'd7,  // RING_ERR_ADDR_LO, RO
    RegErrAddrHi = 4'd8,  // RING_ERR_ADDR_HI, RO
    RegErrResp   = 4'd9,  // RING_ERR_RESP, RO
    RegDropped   = 4'd10  // RING_DROPPED, RO
  } ring_reg_e;

  // RING_CTRL fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlSizeLsb = 8;
  localparam int unsigned CtrlCountLsb = 16;
  // RING_STATUS bits
  localparam int unsigned StatusRunningBit = 0;
  localparam int unsigned StatusErrStopBit = 1;
  localparam int unsigned StatusRefusedBit = 2;
  localparam int unsigned StatusFullBit = 3;
  // RING_ERR_RESP fields (and RD_ERR_RESP)
  localparam int unsigned ErrRespValidBit = 8;

  // Read-channel error log: four words at window offset 0x100 (0x08100 .. 0x0810C)
  localparam int unsigned RdErrBlockBits = 4;  // bytes 0x100 .. 0x10F
  localparam logic [7:0] RdErrBlock = 8'h10;  // window offset [11:4]
  localparam int unsigned NumRdErrRegs = 4;

  typedef enum logic [1:0] {
    RegRdErrAddrLo = 2'd0,  // RD_ERR_ADDR_LO, RO
    RegRdErrAddrHi = 2'd1,  // RD_ERR_ADDR_HI, RO
    RegRdErrResp   = 2'd2,  // RD_ERR_RESP, RO / W1C (bit 8)
    RegRdErrCount  = 2'd3   // RD_ERR_COUNT, RO
  } rd_err_reg_e;

  typedef logic [NumRdErrRegs-1:0][31:0] rd_err_rdata_t;  // read value of every log register

  typedef logic [NumRingRegs-1:0][31:0] ring_rdata_t;  // read value of every ring register

  // A register write delivered to one ring.
  typedef struct packed {
    ring_reg_e   idx;
    logic [31:0] wdata;
  } ring_reg_wr_t;

  // Run state of a ring.
  typedef enum logic [1:0] {
    RingIdle  = 2'd0,  // disabled, nothing in flight
    RingRun   = 2'd1,  // enabled: takes records and issues bursts
    RingDrain = 2'd2,  // disabled or stopped on an error: waits for its bursts in flight
    RingCheck = 2'd3   // enable accepted so far: checks that the ring ends within 40 bits
  } ring_state_e;

  // -------------------------------------------------------------------------------------------
  // Write and read path words
  // -------------------------------------------------------------------------------------------
  typedef logic [acg_pkg::AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [acg_pkg::AxiDataWidth-1:0] beat_data_t;

  // A write burst of one ring: the AXI ID is the ring index.
  typedef struct packed {
    logic [acg_pkg::AxiIdWidth-1:0] id;
    axi_addr_t                      addr;
    logic [BurstLenWidth-1:0]       len;   // beats - 1
  } aw_cmd_t;

  // A write beat; the strobes are always all ones.
  typedef struct packed {
    beat_data_t data;
    logic       last;
  } w_beat_t;

  // A write response.
  typedef struct packed {
    logic [acg_pkg::AxiIdWidth-1:0] id;
    logic [1:0]                     resp;
  } b_rsp_t;

  // A burst a ring wants to issue (the issue engine adds the ID).
  typedef struct packed {
    axi_addr_t                addr;
    logic [BurstLenWidth-1:0] len;   // beats - 1
  } ring_burst_t;

  // A read burst that returned an error: its address and its first response not OKAY.
  typedef struct packed {
    axi_addr_t  addr;
    logic [1:0] resp;
  } rd_err_t;

  // A ring's burst in flight: its address for the error log and the records it completes.
  typedef struct packed {
    axi_addr_t  addr;
    logic [1:0] ends;  // records whose last beat is in the burst
  } burst_track_t;

endpackage
