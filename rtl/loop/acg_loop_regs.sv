// Register window of the tracking-loop engine (0x0A000 .. 0x0AFFF, doc/units/loop.rst): the
// staging registers and LOOP_CMD of the per-channel parameters, LOOP_RB, the counters, the
// coefficient sets and their modes (flops, read by the filter).
//
// Function: an access is decoded from the low 12 address bits and answered one cycle later.
// An accepted LOOP_CMD sets busy and blocks the claims (block_o); once no epoch is in flight
// (pipe_empty_i) the command owns the context RAM ports (cmd_active_o) and steps through the
// channel's four context words, each read in one cycle and, when the command changes it,
// written in the next: WRITE updates the active or the pending groups, READ and READ_PENDING
// load the staging registers and LOOP_RB; RESET only clears the state-valid flag.
// Latency: reg_rsp_valid_o one cycle after reg_req_valid_i; a command is done 9 cycles after the
// pipeline drains (1 for RESET).
// Handshakes: reg_req_valid_i is a pulse with one access outstanding; the RAM requests have no
// back-pressure (the caller gives them the ports while cmd_active_o is high).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_loop_regs #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned ChanWidth = $clog2(NC),
  localparam int unsigned CtxWidth = acg_loop_pkg::CtxWidth,
  localparam int unsigned NumSets = acg_loop_pkg::SetsPerBand * Cfg.num_bands
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset
  // Register window
  input logic reg_req_valid_i,  // access, pulse
  input reg_req_t reg_req_i,
  output logic reg_rsp_valid_o,  // answer, pulse
  output reg_rsp_t reg_rsp_o,
  // Pipeline control
  output logic block_o,  // no claim
  input logic pipe_empty_i,  // no epoch in flight
  // Context RAM access of a command
  output logic cmd_active_o,  // the command owns it
  output logic cmd_rd_req_o,
  output logic cmd_wr_req_o,
  output logic [acg_loop_pkg::CtxWordBits-1:0] cmd_word_o,
  output logic [ChanWidth-1:0] cmd_chan_o,
  output logic [CtxWidth-1:0] cmd_wr_data_o,
  input logic [CtxWidth-1:0] ctx_rd_data_i,
  // Per-channel flags of the command's channel
  input logic pending_i,  // pending groups exist
  input logic state_valid_i,
  output logic state_clr_o,  // RESET acts
  output logic ctrl_set_o,  // control group written
  output logic pend_set_o,  // pending groups written
  // Counters
  input logic epoch_done_i,  // an epoch was taken
  input logic upd_done_i,  // an update was written
  input logic switch_done_i,  // a pending set applied
  // Coefficient sets
  output acg_loop_pkg::loop_coef_set_t [NumSets-1:0] coefs_o,
  output acg_loop_pkg::loop_mode_t [NumSets-1:0] modes_o
);

  import acg_loop_pkg::*;

  localparam int unsigned NF = Cfg.num_fingers;
  localparam int unsigned NumStaging = 9;
  localparam int unsigned CmdChanWidth = 8;
  localparam logic [31:0] StgCtrlMask = 32'h0001_777F;
  localparam logic [31:0] StgSetsMask = 32'h0000_0777;
  localparam logic [31:0] StgRatioMask = 32'h000F_FFFF;
  localparam logic [31:0] CountMax = '1;
  localparam int unsigned SetsBytes = 'h40;

  // Staging register index (the offset's word number from STG_CTRL; 0x018 has none).
  localparam int unsigned StgCtrl = 0;
  localparam int unsigned StgSets = 1;
  localparam int unsigned StgRatio = 3;
  localparam int unsigned StgCarrAid = 4;
  localparam int unsigned StgCodeAid = 5;
  localparam int unsigned StgCarrOvr = 6;
  localparam int unsigned StgCodeOvr = 7;
  localparam int unsigned StgAtEpoch = 8;

  // Command sequence.
  typedef enum logic [1:0] {
    CmdIdle  = 2'd0,  // no command
    CmdDrain = 2'd1,  // accepted: wait for the pipeline to empty
    CmdRead  = 2'd2,  // read context word cmd_word_q
    CmdWrite = 2'd3   // its data: capture, modify and write it back
  } cmd_state_e;

  typedef logic [31:0] word_t;

  cmd_state_e                       cmd_state_d;
  cmd_state_e                       cmd_state_q;
  loop_cmd_op_e                     cmd_op_d;
  loop_cmd_op_e                     cmd_op_q;
  logic           [  ChanWidth-1:0] cmd_chan_d;
  logic           [  ChanWidth-1:0] cmd_chan_q;
  logic           [  NumGroups-1:0] cmd_groups_d;
  logic           [  NumGroups-1:0] cmd_groups_q;
  loop_switch_e                     cmd_timing_d;
  loop_switch_e                     cmd_timing_q;
  logic           [CtxWordBits-1:0] cmd_word_d;
  logic           [CtxWordBits-1:0] cmd_word_q;
  logic                             busy_d;
  logic                             busy_q;
  logic                             refused_d;
  logic                             refused_q;
  logic                             done_d;
  logic                             done_q;
  word_t          [ NumStaging-1:0] stg_d;
  word_t          [ NumStaging-1:0] stg_q;
  word_t          [LoopRbWords-1:0] rb_d;
  word_t          [LoopRbWords-1:0] rb_q;
  logic                             rb_load;
  logic           [  NumGroups-1:0] pend_mask_q;  // of the command's channel, from word 0
  logic                             pend_mask_load;
  word_t                            epochs_q;
  word_t                            updates_q;
  word_t                            switches_q;
  loop_coef_set_t [    NumSets-1:0] coef_d;
  loop_coef_set_t [    NumSets-1:0] coef_q;
  loop_mode_t     [    NumSets-1:0] mode_d;
  loop_mode_t     [    NumSets-1:0] mode_q;
  logic                             rsp_valid_q;
  ctx_front_t                       rd_w0;  // the context word read, by kind
  ctx_pred_t                        rd_w1;
  ctx_base_t                        rd_w2;
  ctx_aid_t                         rd_w3;
  reg_rsp_t                         rsp_d;
  reg_rsp_t                         rsp_q;

  assign rd_w0 = ctx_front_t'(ctx_rd_data_i[$bits(ctx_front_t)-1:0]);
  assign rd_w1 = ctx_pred_t'(ctx_rd_data_i[$bits(ctx_pred_t)-1:0]);
  assign rd_w2 = ctx_base_t'(ctx_rd_data_i[$bits(ctx_base_t)-1:0]);
  assign rd_w3 = ctx_aid_t'(ctx_rd_data_i[$bits(ctx_aid_t)-1:0]);

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  loop_reg_off_t       off;
  loop_reg_off_t       set_off;
  logic                acc_write;
  logic                acc_whole;
  logic                hit_cmd;
  logic                hit_status;
  logic                hit_stg;
  logic          [3:0] stg_idx;
  logic                hit_rb;
  logic          [3:0] rb_idx;
  logic                hit_epochs;
  logic                hit_updates;
  logic                hit_switches;
  logic                hit_coef;
  logic                hit_mode;
  logic          [2:0] coef_set;
  logic          [3:0] coef_k;

  // The offset's bits above the coefficient window's set and coefficient fields.
  logic                unused_set_off;

  assign unused_set_off = ^set_off[LoopWindowBits-1:9];

  always_comb begin : decode
    off = reg_req_i.addr[LoopWindowBits-1:0];
    acc_write = reg_req_i.write;
    // Reads carry no strobe (acg_regs forwards them with wstrb = 0); writes need all four.
    acc_whole = (off[1:0] == 2'b00) && (!reg_req_i.write || (reg_req_i.wstrb == 4'hF));
    hit_cmd = (off == RegLoopCmd);
    hit_status = (off == RegLoopCmdStatus);
    stg_idx = 4'(off[5:2] - RegStgCtrl[5:2]);
    hit_stg = (off >= RegStgCtrl) && (off <= RegStgAtEpoch) && (off != 12'h018);
    hit_rb = (off >= RegLoopRb) && (off < RegLoopRb + loop_reg_off_t'(4 * LoopRbWords));
    rb_idx = off[5:2];
    hit_epochs = (off == RegLoopEpochs);
    hit_updates = (off == RegLoopUpdates);
    hit_switches = (off == RegLoopSwitches);
    set_off = off - RegCoef;
    coef_set = set_off[8:6];
    coef_k = set_off[5:2];
    hit_coef     = (off >= RegCoef) && (off < RegCoef + loop_reg_off_t'(SetsBytes * NumSets))
                && (32'(coef_k) < NumCoefs);
    hit_mode     = (off >= RegCoef) && (off < RegCoef + loop_reg_off_t'(SetsBytes * NumSets))
                && (set_off[5:0] == RegSetModeOff[5:0]);
  end

  // ---------------------------------------------------------------------------------------------
  // Command acceptance
  // ---------------------------------------------------------------------------------------------
  logic                          cmd_write;
  logic                          cmd_legal;
  loop_ctrl_t                    stg_ctrl;
  loop_sets_t                    stg_sets;
  logic       [             3:0] req_op;
  logic       [CmdChanWidth-1:0] req_chan;
  logic       [   NumGroups-1:0] req_groups;
  logic       [             1:0] req_timing;

  always_comb begin : command_check
    logic fingers_ok;
    logic sets_ok;
    logic write_ok;
    req_op = reg_req_i.wdata[11:8];
    req_chan = reg_req_i.wdata[7:0];
    req_groups = reg_req_i.wdata[19:16];
    req_timing = reg_req_i.wdata[21:20];
    stg_ctrl = '{
      lock_sel: stg_q[StgCtrl][16],
      fl: stg_q[StgCtrl][14:12],
      fp: stg_q[StgCtrl][10:8],
      fe: stg_q[StgCtrl][6:4],
      band: stg_q[StgCtrl][3],
      pilot: stg_q[StgCtrl][2],
      host_override: stg_q[StgCtrl][1],
      enable: stg_q[StgCtrl][0]
    };
    stg_sets = '{
      set_long: stg_q[StgSets][10:8],
      set_track: stg_q[StgSets][6:4],
      set_pull: stg_q[StgSets][2:0]
    };
    fingers_ok = (32'(stg_ctrl.fe) < NF) && (32'(stg_ctrl.fp) < NF) && (32'(stg_ctrl.fl) < NF);
    sets_ok = (32'(stg_sets.set_pull) < NumSets) && (32'(stg_sets.set_track) < NumSets)
           && (32'(stg_sets.set_long) < NumSets);
    write_ok = (req_groups != '0) && (req_timing != 2'd3)
            && (!req_groups[GroupCtrl] || fingers_ok) && (!req_groups[GroupProf] || sets_ok);
    cmd_write = reg_req_valid_i && acc_write && acc_whole && hit_cmd;
    cmd_legal = !busy_q && (32'(req_chan) < NC)
             && ((req_op == LoopCmdRead) || (req_op == LoopCmdReset)
             || (req_op == LoopCmdReadPending) || ((req_op == LoopCmdWrite) && write_ok));
  end

  // ---------------------------------------------------------------------------------------------
  // Command sequence: drain, then read (and write back) the four context words in turn
  // ---------------------------------------------------------------------------------------------
  always_comb begin : command_sequence
    cmd_state_d  = cmd_state_q;
    cmd_op_d     = cmd_op_q;
    cmd_chan_d   = cmd_chan_q;
    cmd_groups_d = cmd_groups_q;
    cmd_timing_d = cmd_timing_q;
    cmd_word_d   = cmd_word_q;
    busy_d       = busy_q;
    refused_d    = refused_q;
    done_d       = done_q;
    state_clr_o  = 1'b0;
    case (cmd_state_q)
      CmdIdle: begin
        if (cmd_write && cmd_legal) begin
          cmd_state_d  = CmdDrain;
          cmd_op_d     = loop_cmd_op_e'(req_op);
          cmd_chan_d   = req_chan[ChanWidth-1:0];
          cmd_groups_d = req_groups;
          cmd_timing_d = loop_switch_e'(req_timing);
          cmd_word_d   = '0;
          busy_d       = 1'b1;
          refused_d    = 1'b0;
          done_d       = 1'b0;
        end
      end
      CmdDrain: begin
        if (pipe_empty_i) begin
          if (cmd_op_q == LoopCmdReset) begin
            state_clr_o = 1'b1;
            cmd_state_d = CmdIdle;
            busy_d      = 1'b0;
            done_d      = 1'b1;
          end else begin
            cmd_state_d = CmdRead;
          end
        end
      end
      CmdRead: begin
        cmd_state_d = CmdWrite;
      end
      CmdWrite: begin
        cmd_word_d = cmd_word_q + 1'b1;
        if (cmd_word_q == CtxAid) begin
          cmd_state_d = CmdIdle;
          busy_d      = 1'b0;
          done_d      = 1'b1;
        end else begin
          cmd_state_d = CmdRead;
        end
      end
      default: begin
        cmd_state_d = CmdIdle;
        busy_d      = 1'b0;
      end
    endcase
    // A refused command sets the refused flag; done then describes the refused command, unless
    // a running command is still to finish (it sets done when it ends, in this cycle or later).
    if (cmd_write && !cmd_legal) begin
      refused_d = 1'b1;
      if (!busy_q) begin
        done_d = 1'b0;
      end
    end
  end

  `ACG_FF(cmd_state_q, cmd_state_d, CmdIdle, clk_i, rst_ni)
  `ACG_FF(cmd_op_q, cmd_op_d, LoopCmdNone, clk_i, rst_ni)
  `ACG_FF(cmd_chan_q, cmd_chan_d, '0, clk_i, rst_ni)
  `ACG_FF(cmd_groups_q, cmd_groups_d, '0, clk_i, rst_ni)
  `ACG_FF(cmd_timing_q, cmd_timing_d, SwitchNow, clk_i, rst_ni)
  `ACG_FF(cmd_word_q, cmd_word_d, '0, clk_i, rst_ni)
  `ACG_FF(busy_q, busy_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(refused_q, refused_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(done_q, done_d, 1'b0, clk_i, rst_ni)

  assign block_o      = busy_q;
  assign cmd_active_o = (cmd_state_q == CmdRead) || (cmd_state_q == CmdWrite);
  assign cmd_rd_req_o = (cmd_state_q == CmdRead);
  assign cmd_word_o   = cmd_word_q;
  assign cmd_chan_o   = cmd_chan_q;

  // ---------------------------------------------------------------------------------------------
  // Word modification of WRITE (the RAM output of the read in the previous cycle)
  // ---------------------------------------------------------------------------------------------
  logic is_write;
  logic deferred;

  assign is_write = (cmd_op_q == LoopCmdWrite);
  assign deferred = (cmd_timing_q != SwitchNow);

  always_comb begin : modify
    ctx_front_t w0;
    ctx_base_t w2;
    ctx_aid_t w3;
    loop_words_t aid;
    loop_words_t ovr;
    logic [NumGroups-1:0] mask;
    w0 = rd_w0;
    w2 = rd_w2;
    w3 = rd_w3;
    aid = '{code: stg_q[StgCodeAid], carr: stg_q[StgCarrAid]};
    ovr = '{code: stg_q[StgCodeOvr], carr: stg_q[StgCarrOvr]};
    // A deferred WRITE adds its groups to those already pending.
    mask = (pending_i ? w0.pend_mask : '0) | cmd_groups_q;
    cmd_wr_req_o = 1'b0;
    cmd_wr_data_o = ctx_rd_data_i;
    if ((cmd_state_q == CmdWrite) && is_write) begin
      case (cmd_word_q)
        CtxFront: begin
          cmd_wr_req_o = cmd_groups_q[GroupCtrl] || cmd_groups_q[GroupProf];
          if (!deferred) begin
            if (cmd_groups_q[GroupCtrl]) w0.ctrl = stg_ctrl;
            if (cmd_groups_q[GroupProf]) w0.sets = stg_sets;
          end else begin
            cmd_wr_req_o = 1'b1;
            if (cmd_groups_q[GroupCtrl]) w0.pend_ctrl = stg_ctrl;
            if (cmd_groups_q[GroupProf]) w0.pend_sets = stg_sets;
            w0.pend_mask  = mask;
            w0.pend_mode  = cmd_timing_q;
            w0.pend_epoch = stg_q[StgAtEpoch];
          end
          cmd_wr_data_o = CtxWidth'(w0);
        end
        CtxBase: begin
          cmd_wr_req_o = cmd_groups_q[GroupProf];
          if (deferred) begin
            w2.pend_ratio = stg_q[StgRatio][RatioWidth-1:0];
          end else begin
            w2.ratio = stg_q[StgRatio][RatioWidth-1:0];
          end
          cmd_wr_data_o = CtxWidth'(w2);
        end
        CtxAid: begin
          cmd_wr_req_o = cmd_groups_q[GroupAid] || cmd_groups_q[GroupOvr];
          if (deferred) begin
            if (cmd_groups_q[GroupAid]) w3.pend_aid = aid;
            if (cmd_groups_q[GroupOvr]) w3.pend_ovr = ovr;
          end else begin
            if (cmd_groups_q[GroupAid]) w3.aid = aid;
            if (cmd_groups_q[GroupOvr]) w3.ovr = ovr;
          end
          cmd_wr_data_o = CtxWidth'(w3);
        end
        default: ;
      endcase
    end
  end

  // The pending mask of the channel as word 0 holds it, for READ_PENDING.
  assign pend_mask_load = (cmd_state_q == CmdWrite) && (cmd_word_q == CtxFront);

  `ACG_FFLNR(pend_mask_q, rd_w0.pend_mask, pend_mask_load, clk_i)

  // Flags: a WRITE of the control group now marks the control parameters written; a deferred
  // WRITE marks pending groups. Both act with the write of word 0.
  assign ctrl_set_o = pend_mask_load && is_write && !deferred && cmd_groups_q[GroupCtrl];
  assign pend_set_o = pend_mask_load && is_write && deferred;

  // ---------------------------------------------------------------------------------------------
  // Staging registers: host writes (refused while busy) and READ / READ_PENDING loads
  // ---------------------------------------------------------------------------------------------
  logic stg_write;

  function automatic word_t ctrl_word(loop_ctrl_t ctrl);
    return {
      15'd0,
      ctrl.lock_sel,
      1'b0,
      ctrl.fl,
      1'b0,
      ctrl.fp,
      1'b0,
      ctrl.fe,
      ctrl.band,
      ctrl.pilot,
      ctrl.host_override,
      ctrl.enable
    };
  endfunction

  function automatic word_t sets_word(loop_sets_t sets);
    return {21'd0, sets.set_long, 1'b0, sets.set_track, 1'b0, sets.set_pull};
  endfunction

  always_comb begin : staging
    word_t                 mask;
    logic                  rd_active;
    logic                  rd_pending;
    logic  [NumGroups-1:0] pmask;
    stg_d     = stg_q;
    stg_write = reg_req_valid_i && acc_write && acc_whole && hit_stg && !busy_q;
    case (32'(stg_idx))
      StgCtrl:  mask = StgCtrlMask;
      StgSets:  mask = StgSetsMask;
      StgRatio: mask = StgRatioMask;
      default:  mask = '1;
    endcase
    if (stg_write) begin
      stg_d[stg_idx] = reg_req_i.wdata & mask;
    end
    rd_active  = (cmd_state_q == CmdWrite) && (cmd_op_q == LoopCmdRead);
    rd_pending = (cmd_state_q == CmdWrite) && (cmd_op_q == LoopCmdReadPending) && pending_i;
    pmask      = (cmd_word_q == CtxFront) ? rd_w0.pend_mask : pend_mask_q;
    if (rd_active) begin
      case (cmd_word_q)
        CtxFront: begin
          stg_d[StgCtrl] = ctrl_word(rd_w0.ctrl);
          stg_d[StgSets] = sets_word(rd_w0.sets);
        end
        CtxBase: stg_d[StgRatio] = 32'($unsigned(rd_w2.ratio));
        CtxAid: begin
          stg_d[StgCarrAid] = rd_w3.aid.carr;
          stg_d[StgCodeAid] = rd_w3.aid.code;
          stg_d[StgCarrOvr] = rd_w3.ovr.carr;
          stg_d[StgCodeOvr] = rd_w3.ovr.code;
        end
        default: ;
      endcase
    end
    if (rd_pending) begin
      case (cmd_word_q)
        CtxFront: begin
          if (pmask[GroupCtrl]) stg_d[StgCtrl] = ctrl_word(rd_w0.pend_ctrl);
          if (pmask[GroupProf]) stg_d[StgSets] = sets_word(rd_w0.pend_sets);
        end
        CtxBase: begin
          if (pmask[GroupProf]) stg_d[StgRatio] = 32'($unsigned(rd_w2.pend_ratio));
        end
        CtxAid: begin
          if (pmask[GroupAid]) begin
            stg_d[StgCarrAid] = rd_w3.pend_aid.carr;
            stg_d[StgCodeAid] = rd_w3.pend_aid.code;
          end
          if (pmask[GroupOvr]) begin
            stg_d[StgCarrOvr] = rd_w3.pend_ovr.carr;
            stg_d[StgCodeOvr] = rd_w3.pend_ovr.code;
          end
        end
        default: ;
      endcase
    end
  end

  for (genvar stg = 0; stg < NumStaging; stg++) begin : gen_staging
    `ACG_FF(stg_q[stg], stg_d[stg], (stg == StgCtrl) ? StgCtrlReset : '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // LOOP_RB: the state read by READ (wider fields sign-extended)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : readback
    rb_d    = rb_q;
    rb_load = (cmd_state_q == CmdWrite) && (cmd_op_q == LoopCmdRead);
    case (cmd_word_q)
      CtxFront: begin
        rb_d[0][0]    = state_valid_i;
        rb_d[0][5]    = rd_w0.full;
        rb_d[0][6]    = rd_w0.prev_sym_end;
        rb_d[0][8]    = pending_i;
        rb_d[0][10:9] = pending_i ? rd_w0.pend_mode : 2'd0;
      end
      CtxPred: begin
        rb_d[0][1]     = rd_w1.rv;
        rb_d[0][3:2]   = rd_w1.q;
        rb_d[0][31:16] = rd_w1.thr;
        rb_d[3]        = rd_w1.p;
        rb_d[4]        = rd_w1.w[31:0];
        rb_d[5]        = 32'($signed(rd_w1.w[WideWidth-1:32]));
        rb_d[6]        = rd_w1.a[31:0];
        rb_d[7]        = 32'($signed(rd_w1.a[WideWidth-1:32]));
        rb_d[8]        = rd_w1.yp[31:0];
        rb_d[9]        = 32'($signed(rd_w1.yp[WideWidth-1:32]));
        rb_d[10]       = rd_w1.c[31:0];
        rb_d[11]       = 32'($signed(rd_w1.c[CodeIntWidth-1:32]));
        rb_d[14]       = rd_w1.s[31:0];
        rb_d[15]       = 32'($signed(rd_w1.s[WideWidth-1:32]));
      end
      CtxBase: begin
        rb_d[0][4] = rd_w2.up;
        rb_d[1]    = rd_w2.bc;
        rb_d[2]    = rd_w2.bk;
        rb_d[12]   = rd_w2.uc;
        rb_d[13]   = rd_w2.uk;
      end
      default: ;
    endcase
    if (rb_load && (cmd_word_q == CtxFront)) begin
      rb_d[0][7]     = 1'b0;
      rb_d[0][15:11] = '0;
    end
  end

  for (genvar rb = 0; rb < LoopRbWords; rb++) begin : gen_readback
    `ACG_FFL(rb_q[rb], rb_d[rb], rb_load, '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Counters, saturating
  // ---------------------------------------------------------------------------------------------
  `ACG_FFL(epochs_q, epochs_q + 1'b1, epoch_done_i && (epochs_q != CountMax), '0, clk_i, rst_ni)
  `ACG_FFL(updates_q, updates_q + 1'b1, upd_done_i && (updates_q != CountMax), '0, clk_i, rst_ni)
  `ACG_FFL(switches_q, switches_q + 1'b1, switch_done_i && (switches_q != CountMax), '0, clk_i,
           rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Coefficient sets and modes
  // ---------------------------------------------------------------------------------------------
  logic coef_write;
  logic mode_write;

  always_comb begin : coefficients
    coef_d     = coef_q;
    mode_d     = mode_q;
    coef_write = reg_req_valid_i && acc_write && acc_whole && hit_coef;
    mode_write = reg_req_valid_i && acc_write && acc_whole && hit_mode;
    if (coef_write) begin
      coef_d[coef_set][coef_k].mant  = reg_req_i.wdata[CoefMantWidth-1:0];
      coef_d[coef_set][coef_k].shift = reg_req_i.wdata[16+:CoefShiftWidth];
    end
    if (mode_write) begin
      mode_d[coef_set].fll_wide = reg_req_i.wdata[0];
      mode_d[coef_set].coh_sym  = reg_req_i.wdata[1];
    end
  end

  `ACG_FF(coef_q, coef_d, '0, clk_i, rst_ni)
  `ACG_FF(mode_q, mode_d, '0, clk_i, rst_ni)

  assign coefs_o = coef_q;
  assign modes_o = mode_q;

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  always_comb begin : response
    word_t rdata;
    logic  error;
    rdata = '0;
    error = 1'b0;
    if (!acc_whole) begin
      error = 1'b1;
    end else if (hit_cmd) begin
      rdata = '0;
    end else if (hit_status) begin
      rdata = {29'd0, done_q, refused_q, busy_q};
      error = acc_write;
    end else if (hit_stg) begin
      rdata = stg_q[stg_idx];
      error = acc_write && busy_q;
    end else if (hit_rb) begin
      rdata = rb_q[rb_idx];
      error = acc_write;
    end else if (hit_epochs) begin
      rdata = epochs_q;
      error = acc_write;
    end else if (hit_updates) begin
      rdata = updates_q;
      error = acc_write;
    end else if (hit_switches) begin
      rdata = switches_q;
      error = acc_write;
    end else if (hit_coef) begin
      rdata = {10'd0, coef_q[coef_set][coef_k].shift, coef_q[coef_set][coef_k].mant};
    end else if (hit_mode) begin
      rdata = {30'd0, mode_q[coef_set].coh_sym, mode_q[coef_set].fll_wide};
    end else begin
      error = 1'b1;
    end
    rsp_d       = '0;
    rsp_d.rdata = error ? '0 : rdata;
    rsp_d.error = error;
  end

  `ACG_FF(rsp_valid_q, reg_req_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(rsp_q, rsp_d, reg_req_valid_i, clk_i)

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_channels, NC <= (1 << CmdChanWidth))
  `ACG_ASSERT_INIT(check_sets, acg_pkg::acg_is_pow2(NumSets) && (NumSets <= MaxSets))
  `ACG_ASSERT_INIT(check_ctrl_width, $bits(loop_ctrl_t) == 14)
  localparam bit StagingContiguous = (RegStgSets == RegStgCtrl + 12'h4)
      && (RegStgRatio == RegStgCtrl + 12'hC) && (RegStgCarrAid == RegStgCtrl + 12'h10)
      && (RegStgCodeAid == RegStgCtrl + 12'h14) && (RegStgCarrOvr == RegStgCtrl + 12'h18)
      && (RegStgCodeOvr == RegStgCtrl + 12'h1C) && (RegStgAtEpoch == RegStgCtrl + 12'h20);
  `ACG_ASSERT_INIT(check_staging_offsets, StagingContiguous)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_valid_known, !$isunknown(reg_req_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(req_known, reg_req_valid_i |-> !$isunknown(reg_req_i), clk_i, rst_ni)
  `ACG_ASSUME(one_outstanding, reg_req_valid_i |=> !reg_req_valid_i, clk_i, rst_ni)
  `ACG_ASSERT(busy_matches_state, busy_q == (cmd_state_q != CmdIdle), clk_i, rst_ni)
  `ACG_ASSERT(active_when_empty, cmd_active_o |-> pipe_empty_i, clk_i, rst_ni)
  `ACG_ASSERT(clear_when_empty, state_clr_o |-> pipe_empty_i, clk_i, rst_ni)
  `ACG_ASSERT(chan_in_range, busy_q |-> (32'(cmd_chan_q) < NC), clk_i, rst_ni)
  `ACG_ASSERT(timing_legal, busy_q |-> cmd_timing_q != loop_switch_e'(2'd3), clk_i, rst_ni)
  `ACG_ASSERT(rsp_known, reg_rsp_valid_o |-> !$isunknown(reg_rsp_o.error), clk_i, rst_ni)
`endif

endmodule
