// Register window of the snapshot unit (0x0D000 .. 0x0DFFF; the register map, section Snapshot
// capture): SNAP_CMD, SNAP_STATUS, SNAP_CFG, SNAP_LEN, SNAP_START, SNAP_OFFSET, SNAP_FIRST,
// SNAP_DELIVERED, SNAP_INFO.
// Function: the access is registered, then decoded from its low 12 address bits. Only whole
// 32-bit words are accepted; a partial strobe, a misaligned or unmapped offset, a write to a
// read-only register, an ARM while busy or a SNAP_CMD write with ARM and ABORT both set answers
// SLVERR and changes nothing. An accepted ARM pulses arm_o with the configuration registers and
// the next sequence number; ABORT pulses abort_o. The end of a snapshot sets the sticky status
// bits of its class and the status code, and for overrun, band stop and refusals pulses
// evt_error_o. SNAP_FIRST is read LO then HI through a holding register.
// Latency: reg_rsp_valid_o two cycles after reg_req_valid_i; a write takes effect at the end of
// the second cycle; evt_error_o one cycle after end_valid_i.
// Handshakes: reg_req_valid_i is a pulse with one access outstanding; every other input is a
// one-cycle pulse or a level.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_snap_regs #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t
) (
  input  logic                              clk_i,            // core clock
  input  logic                              rst_ni,           // asynchronous reset, active low
  // Register window
  input  logic                              reg_req_valid_i,  // access, one-cycle pulse
  input  reg_req_t                          reg_req_i,
  output logic                              reg_rsp_valid_o,  // answer, one-cycle pulse
  output reg_rsp_t                          reg_rsp_o,
  // Run control
  output logic                              arm_o,            // ARM accepted (pulse)
  output acg_snap_pkg::snap_req_t           req_o,            // the snapshot asked for
  output acg_snap_pkg::seq_t                seq_o,            // its sequence number
  output logic                              abort_o,          // ABORT (pulse)
  input  logic                              busy_i,           // a snapshot is armed or running
  input  logic                              waiting_i,        // armed, no sample read yet
  input  acg_pkg::sample_idx_t              first_i,          // SNAP_FIRST
  input  logic                       [31:0] delivered_i,      // SNAP_DELIVERED
  input  logic                              end_valid_i,      // a snapshot ended (pulse)
  input  acg_snap_pkg::snap_status_e        end_status_i,     // how
  // Event
  output logic                              evt_error_o       // IRQ_STATUS[6] (pulse)
);

  import acg_snap_pkg::*;

  localparam int unsigned OffWidth = 12;
  localparam int unsigned StickyBits = 5;  // done, lost, refused, band stopped, aborted

  typedef logic [31:0] word_t;
  typedef logic [OffWidth-1:0] off_t;

  logic                          req_valid_q;
  reg_req_t                      req_q;
  off_t                          offset;
  logic                          whole;
  logic                          wr;
  logic                          rd;
  logic                          cmd_arm;
  logic                          cmd_abort;
  logic                          cmd_bad;
  logic                          ro_hit;
  logic                          mapped;
  logic                          refuse;
  word_t                         rdata;
  logic                          band_q;
  snap_mode_e                    mode_q;
  word_t                         len_q;
  word_t                         start_lo_q;
  logic         [          15:0] start_hi_q;
  word_t                         offset_q;
  logic         [          15:0] first_hold_d;
  logic         [          15:0] first_hold_q;
  seq_t                          seq_d;
  seq_t                          seq_q;
  logic         [StickyBits-1:0] sticky_d;
  logic         [StickyBits-1:0] sticky_q;  // SNAP_STATUS[6:2]
  snap_status_e                  code_q;
  logic                          evt_d;
  reg_rsp_t                      rsp_d;

  `ACG_FF(req_valid_q, reg_req_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(req_q, reg_req_i, reg_req_valid_i, clk_i)

  // -------------------------------------------------------------------------------------------
  // Decode (second cycle)
  // -------------------------------------------------------------------------------------------
  always_comb begin : decode
    offset = req_q.addr[OffWidth-1:0];
    whole = (offset[1:0] == 2'b00) && (!req_q.write || (req_q.wstrb == 4'hF));
    cmd_arm = req_q.wdata[CmdArm];
    cmd_abort = req_q.wdata[CmdAbort];
    cmd_bad = (cmd_arm && cmd_abort) || (cmd_arm && busy_i);
    ro_hit = offset inside {RegFirstLo, RegFirstHi, RegDelivered, RegInfo};
    mapped    = offset inside {RegCmd, RegStatus, RegCfg, RegLen, RegStartLo, RegStartHi,
                               RegOffset, RegFirstLo, RegFirstHi, RegDelivered, RegInfo};
    refuse    = !whole || !mapped || (req_q.write && ro_hit)
             || (req_q.write && (offset == RegCmd) && cmd_bad);
    wr = req_valid_q && req_q.write && !refuse;
    rd = req_valid_q && !req_q.write && !refuse;
    arm_o = wr && (offset == RegCmd) && cmd_arm;
    abort_o = wr && (offset == RegCmd) && cmd_abort;
  end

  // -------------------------------------------------------------------------------------------
  // Configuration registers and the request of an ARM
  // -------------------------------------------------------------------------------------------
  `ACG_FFL(band_q, req_q.wdata[CfgBand], wr && (offset == RegCfg), 1'b0, clk_i, rst_ni)
  `ACG_FFL(mode_q, snap_mode_e'(req_q.wdata[CfgMode]), wr && (offset == RegCfg), SnapModeIndex,
           clk_i, rst_ni)
  `ACG_FFL(len_q, req_q.wdata, wr && (offset == RegLen), '0, clk_i, rst_ni)
  `ACG_FFL(start_lo_q, req_q.wdata, wr && (offset == RegStartLo), '0, clk_i, rst_ni)
  `ACG_FFL(start_hi_q, req_q.wdata[15:0], wr && (offset == RegStartHi), '0, clk_i, rst_ni)
  `ACG_FFL(offset_q, req_q.wdata, wr && (offset == RegOffset), '0, clk_i, rst_ni)

  always_comb begin : arm_request
    req_o        = '0;
    req_o.band   = band_q;
    req_o.mode   = mode_q;
    req_o.len    = len_q;
    req_o.start  = {start_hi_q, start_lo_q};
    req_o.offset = offset_q;
    seq_d        = arm_o ? (seq_q + seq_t'(1)) : seq_q;
    seq_o        = seq_d;
  end

  `ACG_FF(seq_q, seq_d, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Status: sticky bits of the end, code, error event
  // -------------------------------------------------------------------------------------------
  always_comb begin : status_next
    logic [StickyBits-1:0] set;
    set = '0;
    if (end_valid_i) begin
      set[StDone-StDone] = 1'b1;
      set[StLost-StDone] = end_status_i == SnapOverrun;
      set[StRefused-StDone]    = end_status_i inside {SnapRefusedOld, SnapRefusedBefore,
                                                      SnapRefusedBand, SnapRefusedLen};
      set[StBandStop-StDone] = end_status_i == SnapBandStopped;
      set[StAborted-StDone] = end_status_i == SnapAborted;
    end
    sticky_d = sticky_q;
    if (wr && (offset == RegStatus)) begin
      sticky_d = sticky_q & ~req_q.wdata[StAborted:StDone];
    end
    sticky_d = sticky_d | set;
    evt_d    = end_valid_i && !(end_status_i inside {SnapOk, SnapAborted});
  end

  `ACG_FF(sticky_q, sticky_d, '0, clk_i, rst_ni)
  `ACG_FFL(code_q, end_status_i, end_valid_i, SnapOk, clk_i, rst_ni)
  `ACG_FF(evt_error_o, evt_d, 1'b0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Read data and the answer
  // -------------------------------------------------------------------------------------------
  always_comb begin : read_data
    rdata        = '0;
    first_hold_d = first_hold_q;
    case (offset)
      RegStatus: begin
        rdata[StBusy]             = busy_i;
        rdata[StWaiting]          = waiting_i;
        rdata[StAborted:StDone]   = sticky_q;
        rdata[StCodeLsb+:4]       = code_q;
        rdata[StSeqLsb+:SeqWidth] = seq_q;
      end
      RegCfg: begin
        rdata[CfgBand] = band_q;
        rdata[CfgMode] = mode_q;
      end
      RegLen:       rdata = len_q;
      RegStartLo:   rdata = start_lo_q;
      RegStartHi:   rdata = {16'h0, start_hi_q};
      RegOffset:    rdata = offset_q;
      RegFirstLo: begin
        rdata = first_i[31:0];
        if (rd) begin
          first_hold_d = first_i[47:32];
        end
      end
      RegFirstHi:   rdata = {16'h0, first_hold_q};
      RegDelivered: rdata = delivered_i;
      RegInfo: begin
        rdata[15:0]  = 16'(RecSamples);
        rdata[23:16] = 8'(BeatSamples);
        rdata[27:24] = 4'(Cfg.sbuf_comp_bits);
      end
      default:      rdata = '0;
    endcase
    rsp_d       = '0;
    rsp_d.rdata = rd ? rdata : '0;
    rsp_d.error = refuse;
  end

  `ACG_FF(first_hold_q, first_hold_d, '0, clk_i, rst_ni)
  `ACG_FF(reg_rsp_valid_o, req_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(reg_rsp_o, rsp_d, req_valid_q, clk_i)

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_rsp_type, $bits(reg_rsp_t) == 33)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_valid_known, !$isunknown({reg_req_valid_i, end_valid_i, busy_i}), clk_i, rst_ni)
  // One access outstanding: no request while one is decoded.
  `ACG_ASSUME(one_access, reg_req_valid_i |-> !req_valid_q, clk_i, rst_ni)
  `ACG_ASSERT(arm_when_idle, arm_o |-> !busy_i, clk_i, rst_ni)
  `ACG_ASSERT(arm_abort_exclusive, !(arm_o && abort_o), clk_i, rst_ni)
  `ACG_ASSERT(end_while_busy, end_valid_i |-> busy_i, clk_i, rst_ni)
`endif

endmodule
