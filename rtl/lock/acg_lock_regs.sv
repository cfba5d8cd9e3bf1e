// Register window of the lock unit (0x0B000 .. 0x0BFFF, doc/units/lock.rst): LOCK_CMD and the
// staging registers of the per-channel parameters, LOCK_RB, the global parameters, the epoch
// counter, and the lock-change status (LOCK_STAT, LOCK_CHG, LOCK_IEN) with its event.
//
// Function: an access is decoded from the low 12 address bits and answered one cycle later. An
// accepted LOCK_CMD sets busy and blocks the intake (block_o); once the pipeline is empty and
// the RAMs are free (act_ok_i) the command acts in one cycle: WRITE writes the parameter word and
// marks the channel for restart, RESET marks it, READ reads the channel's RAM words and one cycle
// later loads the staging registers and LOCK_RB. A result (stat_valid_i) updates LOCK_STAT, sets
// LOCK_CHG on a masked change and pulses evt_lock_o by the coalescing rule.
// Latency: reg_rsp_valid_o one cycle after reg_req_valid_i; a command is done one cycle after
// the pipeline drains (two for READ); evt_lock_o one cycle after stat_valid_i.
// Handshakes: reg_req_valid_i is a pulse with one access outstanding; the command ports are
// requests without back-pressure, honoured in the cycle they are raised.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lock_regs #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned ChanWidth = $clog2(NC)
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Register window
  input logic reg_req_valid_i,  // access, one-cycle pulse
  input reg_req_t reg_req_i,
  output logic reg_rsp_valid_o,  // answer, one-cycle pulse
  output reg_rsp_t reg_rsp_o,
  // Global parameters
  output acg_lock_pkg::lock_glob_t glob_o,
  // Pipeline control and command access
  output logic block_o,  // a command waits or acts
  output logic busy_o,  // a command is running
  input logic act_ok_i,  // no epoch in the pipeline, RAMs free
  output logic cmd_wr_o,  // WRITE acts
  output logic cmd_mark_o,  // WRITE or RESET acts
  output logic cmd_rd_o,  // READ acts: read every RAM
  output logic [ChanWidth-1:0] cmd_chan_o,
  output acg_lock_pkg::lock_par_t cmd_par_o,  // staging as a parameter word
  input acg_lock_pkg::lock_pc_t rd_pc_i,  // READ data, cycle after cmd_rd_o
  input acg_lock_pkg::lock_fr_t rd_fr_i,
  input acg_lock_pkg::lock_sr_t rd_sr_i,
  input logic [acg_pkg::Cn0Width-1:0] rd_cn0_i,
  input logic rd_marked_i,  // the channel is marked
  // Epochs and results
  input logic epoch_taken_i,  // an epoch was taken
  input logic stat_valid_i,  // a result is formed
  input logic [ChanWidth-1:0] stat_chan_i,
  input acg_pkg::lock_status_t stat_i,
  output logic [NC-1:0] stat_code_lock_o,  // LOCK_STAT code lock bit per channel
  output logic evt_lock_o  // lock-change event
);

  import acg_lock_pkg::*;

  localparam int unsigned NF = Cfg.num_fingers;
  localparam int unsigned ChgWords = (NC + 31) / 32;
  localparam int unsigned StatWords = (NC + 3) / 4;
  localparam int unsigned CmdChanWidth = 8;
  localparam logic [31:0] CountMax = '1;
  localparam int unsigned ChgIdxWidth = $clog2(ChgWords * 32);

  typedef logic [31:0] word_t;
  typedef logic [ChanWidth-1:0] chan_t;

  typedef enum logic [1:0] {
    CmdIdle    = 2'd0,  // no command
    CmdDrain   = 2'd1,  // accepted: wait for the pipeline to empty, then act
    CmdCapture = 2'd2   // READ: the RAM words arrive, load staging and LOCK_RB
  } cmd_state_e;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  cmd_state_e                               cmd_state_d;
  cmd_state_e                               cmd_state_q;
  lock_cmd_op_e                             cmd_op_d;
  lock_cmd_op_e                             cmd_op_q;
  chan_t                                    cmd_chan_d;
  chan_t                                    cmd_chan_q;
  logic                                     busy_d;
  logic                                     busy_q;
  logic                                     refused_d;
  logic                                     refused_q;
  logic                                     done_d;
  logic                                     done_q;
  word_t                                    stg_ctrl_d;
  word_t                                    stg_ctrl_q;
  word_t                                    stg_sym_d;
  word_t                                    stg_sym_q;
  word_t                                    stg_cn0_d;
  word_t                                    stg_cn0_q;
  word_t                                    stg_corr_d;
  word_t                                    stg_corr_q;
  word_t                 [     RbWords-1:0] rb_d;
  word_t                 [     RbWords-1:0] rb_q;
  logic                                     rb_load;
  word_t                                    k1_d;
  word_t                                    k1_q;
  word_t                                    k2_d;
  word_t                                    k2_q;
  word_t                                    cnt_d;
  word_t                                    cnt_q;
  word_t                                    cn0_cfg_d;
  word_t                                    cn0_cfg_q;
  word_t                                    cl_thr_d;
  word_t                                    cl_thr_q;
  word_t                                    bsync_d;
  word_t                                    bsync_q;
  word_t                                    flock_d;
  word_t                                    flock_q;
  word_t                                    irq_mask_d;
  word_t                                    irq_mask_q;
  word_t                                    epochs_d;
  word_t                                    epochs_q;
  acg_pkg::lock_status_t [          NC-1:0] stat_d;
  acg_pkg::lock_status_t [          NC-1:0] stat_q;
  logic                  [ ChgWords*32-1:0] chg_d;
  logic                  [ ChgWords*32-1:0] chg_q;
  logic                  [ ChgWords*32-1:0] ien_d;
  logic                  [ ChgWords*32-1:0] ien_q;
  logic                                     evt_d;
  logic                                     evt_q;
  logic                                     rsp_valid_d;
  logic                                     rsp_valid_q;
  reg_rsp_t                                 rsp_d;
  reg_rsp_t                                 rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  lock_reg_off_t                            off;
  logic                                     acc_write;
  logic                                     full_strobe;
  logic                                     wr_ok;
  logic                                     hit_stg;
  logic                                     hit_rb;
  logic                                     hit_stat;
  logic                                     hit_chg;
  logic                                     hit_ien;
  logic                  [             9:0] word_idx;
  logic                  [             9:0] stat_word;
  logic                  [             9:0] chg_word;
  logic                  [             9:0] ien_word;
  lock_par_t                                stg_par;
  logic                                     write_bad;
  logic                                     cmd_write;
  lock_cmd_op_e                             req_op;
  logic                  [CmdChanWidth-1:0] req_chan;
  logic                                     cmd_ok;

  always_comb begin : decode
    off = reg_req_i.addr[RegOffWidth-1:0];
    acc_write = reg_req_valid_i && reg_req_i.write;
    full_strobe = (reg_req_i.wstrb == 4'hF);
    wr_ok = acc_write && full_strobe;
    word_idx = off[11:2];
    stat_word = word_idx - 10'(OffStat >> 2);
    chg_word = word_idx - 10'(OffChg >> 2);
    ien_word = word_idx - 10'(OffIen >> 2);
    hit_stg     = (off == OffStgCtrl) || (off == OffStgSym) || (off == OffStgCn0)
               || (off == OffStgCorr);
    hit_rb = (off >= OffRb) && (off < OffRb + lock_reg_off_t'(4 * RbWords));
    hit_stat = (off >= OffStat) && (off < OffStat + lock_reg_off_t'(4 * StatWords));
    hit_chg = (off >= OffChg) && (off < OffChg + lock_reg_off_t'(4 * ChgWords));
    hit_ien = (off >= OffIen) && (off < OffIen + lock_reg_off_t'(4 * ChgWords));
    stg_par = lock_par_from_stg(stg_ctrl_q, stg_sym_q, stg_cn0_q, stg_corr_q);
    write_bad   = (32'(stg_par.fp) >= NF) || (stg_par.mode == 2'd3)
               || (stg_par.win < LenWidth'(LenMin)) || (stg_par.win > LenWidth'(LenMax))
               || (stg_par.sym_len == '0) || (stg_par.sym_len > LenWidth'(LenMax))
               || (stg_par.sym_ofs >= stg_par.sym_len)
               || ((stg_par.mode == LockModeSearch) && (stg_par.win != stg_par.sym_len));
    req_op = lock_cmd_op_e'(reg_req_i.wdata[11:8]);
    req_chan = reg_req_i.wdata[7:0];
    cmd_write = wr_ok && (off == OffCmd);
    cmd_ok      = !busy_q && (32'(req_chan) < NC)
               && ((req_op == LockCmdRead) || (req_op == LockCmdReset)
                   || ((req_op == LockCmdWrite) && !write_bad));
  end

  // ---------------------------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------------------------
  word_t rdata;
  logic  bad;
  logic  read_only;

  always_comb begin : answer
    rdata     = '0;
    bad       = 1'b0;
    read_only = 1'b0;
    case (1'b1)
      off == OffCmd:      rdata = '0;
      off == OffCmdStatus: begin
        rdata     = {29'b0, done_q, refused_q, busy_q};
        read_only = 1'b1;
      end
      off == OffStgCtrl:  rdata = stg_ctrl_q;
      off == OffStgSym:   rdata = stg_sym_q;
      off == OffStgCn0:   rdata = stg_cn0_q;
      off == OffStgCorr:  rdata = stg_corr_q;
      hit_rb: begin
        rdata     = rb_q[word_idx[1:0]];
        read_only = 1'b1;
      end
      off == OffK1:       rdata = k1_q;
      off == OffK2:       rdata = k2_q;
      off == OffCnt:      rdata = cnt_q;
      off == OffCn0Cfg:   rdata = cn0_cfg_q;
      off == OffClThr:    rdata = cl_thr_q;
      off == OffBsyncCfg: rdata = bsync_q;
      off == OffFlockCfg: rdata = flock_q;
      off == OffIrqMask:  rdata = irq_mask_q;
      off == OffEpochs: begin
        rdata     = epochs_q;
        read_only = 1'b1;
      end
      hit_stat: begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (32'(stat_word) * 4 + b < NC) begin
            rdata[8*b+:8] = stat_q[32'(stat_word)*4+b];
          end
        end
        read_only = 1'b1;
      end
      hit_chg:            rdata = chg_q[32*32'(chg_word)+:32];
      hit_ien:            rdata = ien_q[32*32'(ien_word)+:32];
      default:            bad = 1'b1;
    endcase
    if (reg_req_i.write && (!full_strobe || read_only || (hit_stg && busy_q))) begin
      bad = 1'b1;
    end
    rsp_valid_d = reg_req_valid_i;
    rsp_d       = '0;
    rsp_d.error = bad;
    rsp_d.rdata = (reg_req_i.write || bad) ? '0 : rdata;
  end

  // ---------------------------------------------------------------------------------------------
  // Staging, global parameters and the epoch counter
  // ---------------------------------------------------------------------------------------------
  logic stg_write;

  always_comb begin : staging_next
    stg_write  = wr_ok && !busy_q;
    stg_ctrl_d = stg_ctrl_q;
    stg_sym_d  = stg_sym_q;
    stg_cn0_d  = stg_cn0_q;
    stg_corr_d = stg_corr_q;
    if (stg_write && (off == OffStgCtrl)) stg_ctrl_d = reg_req_i.wdata & MaskStgCtrl;
    if (stg_write && (off == OffStgSym)) stg_sym_d = reg_req_i.wdata & MaskStgSym;
    if (stg_write && (off == OffStgCn0)) stg_cn0_d = reg_req_i.wdata & MaskLow16;
    if (stg_write && (off == OffStgCorr)) stg_corr_d = reg_req_i.wdata;
    if (rb_load) begin
      stg_ctrl_d = {
        11'b0,
        rd_pc_i.par.ps,
        5'b0,
        rd_pc_i.par.fp,
        2'b0,
        rd_pc_i.par.mode,
        1'b0,
        rd_pc_i.par.fl_auto,
        rd_pc_i.par.fl_en,
        rd_pc_i.par.enable
      };
      stg_sym_d = {11'b0, rd_pc_i.par.sym_ofs, 3'b0, rd_pc_i.par.sym_len, 3'b0, rd_pc_i.par.win};
      stg_cn0_d = {16'b0, rd_pc_i.par.cn0_ofs};
      stg_corr_d = rd_pc_i.par.corr;
    end
  end

  always_comb begin : globals_next
    k1_d       = k1_q;
    k2_d       = k2_q;
    cnt_d      = cnt_q;
    cn0_cfg_d  = cn0_cfg_q;
    cl_thr_d   = cl_thr_q;
    bsync_d    = bsync_q;
    flock_d    = flock_q;
    irq_mask_d = irq_mask_q;
    if (wr_ok && (off == OffK1)) k1_d = reg_req_i.wdata & MaskLow16;
    if (wr_ok && (off == OffK2)) k2_d = reg_req_i.wdata & MaskLow16;
    if (wr_ok && (off == OffCnt)) cnt_d = reg_req_i.wdata;
    if (wr_ok && (off == OffCn0Cfg)) cn0_cfg_d = reg_req_i.wdata & MaskCn0Cfg;
    if (wr_ok && (off == OffClThr)) cl_thr_d = reg_req_i.wdata & MaskLow16;
    if (wr_ok && (off == OffBsyncCfg)) bsync_d = reg_req_i.wdata & MaskBsyncCfg;
    if (wr_ok && (off == OffFlockCfg)) flock_d = reg_req_i.wdata & MaskFlockCfg;
    if (wr_ok && (off == OffIrqMask)) irq_mask_d = reg_req_i.wdata & MaskIrqMask;
    epochs_d = (epoch_taken_i && (epochs_q != CountMax)) ? epochs_q + 32'd1 : epochs_q;
  end

  always_comb begin : globals_out
    glob_o.k1           = k1_q[15:0];
    glob_o.k2           = k2_q[15:0];
    glob_o.lp           = cnt_q[15:0];
    glob_o.lo           = cnt_q[31:16];
    glob_o.cn0_shift    = cn0_cfg_q[2:0];
    glob_o.cn0_min      = cn0_cfg_q[15:8];
    glob_o.cl_thr       = cl_thr_q[15:0];
    glob_o.bin_shift    = bsync_q[3:0];
    glob_o.margin_shift = bsync_q[7:4];
    glob_o.nconf        = bsync_q[15:8];
    glob_o.nfl          = flock_q[7:0];
    glob_o.fl_shift     = flock_q[11:8];
    glob_o.irq_mask     = irq_mask_q[MaskBits-1:0];
  end

  // ---------------------------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------------------------
  logic act;

  always_comb begin : command_next
    cmd_state_d = cmd_state_q;
    cmd_op_d    = cmd_op_q;
    cmd_chan_d  = cmd_chan_q;
    busy_d      = busy_q;
    refused_d   = refused_q;
    done_d      = done_q;
    rb_load     = 1'b0;
    act         = (cmd_state_q == CmdDrain) && act_ok_i;
    if (cmd_write) begin
      if (cmd_ok) begin
        cmd_state_d = CmdDrain;
        cmd_op_d    = req_op;
        cmd_chan_d  = chan_t'(req_chan);
        busy_d      = 1'b1;
        refused_d   = 1'b0;
        done_d      = 1'b0;
      end else begin
        refused_d = 1'b1;
        if (!busy_q) begin
          done_d = 1'b0;
        end
      end
    end
    if (act) begin
      if (cmd_op_q == LockCmdRead) begin
        cmd_state_d = CmdCapture;
      end else begin
        cmd_state_d = CmdIdle;
        busy_d      = 1'b0;
        done_d      = 1'b1;
      end
    end
    if (cmd_state_q == CmdCapture) begin
      rb_load     = 1'b1;
      cmd_state_d = CmdIdle;
      busy_d      = 1'b0;
      done_d      = 1'b1;
    end
  end

  always_comb begin : command_ports
    block_o    = (cmd_state_q != CmdIdle);
    busy_o     = busy_q;
    cmd_wr_o   = act && (cmd_op_q == LockCmdWrite);
    cmd_mark_o = act && ((cmd_op_q == LockCmdWrite) || (cmd_op_q == LockCmdReset));
    cmd_rd_o   = act && (cmd_op_q == LockCmdRead);
    cmd_chan_o = cmd_chan_q;
    cmd_par_o  = stg_par;
  end

  always_comb begin : readback_next
    rb_d = rb_q;
    if (rb_load) begin
      rb_d = '0;
      if (!rd_marked_i) begin
        rb_d[0] = {rd_cn0_i, 8'b0, stat_q[cmd_chan_q]};
        rb_d[1] = 32'($signed(rd_fr_i.f));
        rb_d[2] = {rd_fr_i.oc, rd_fr_i.pc};
        rb_d[3] = {rd_sr_i.stab, 3'b0, rd_sr_i.cand, 3'b0, rd_sr_i.edge_bin, 3'b0, rd_pc_i.ct.hp};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lock status, change bits and event
  // ---------------------------------------------------------------------------------------------
  logic chg_set;
  logic chg_clr_same;
  logic [ChgWords*32-1:0] chg_clr;
  logic [ChgIdxWidth-1:0] stat_idx;

  always_comb begin : lock_change_next
    stat_d  = stat_q;
    chg_d   = chg_q;
    ien_d   = ien_q;
    chg_clr = '0;
    if (wr_ok && hit_chg) begin
      chg_clr[32*32'(chg_word)+:32] = reg_req_i.wdata;
    end
    if (wr_ok && hit_ien) begin
      ien_d[32*32'(ien_word)+:32] = reg_req_i.wdata;
    end
    chg_set      = stat_valid_i
                && (((stat_i ^ stat_q[stat_chan_i]) & {2'b0, irq_mask_q[MaskBits-1:0]}) != '0);
    stat_idx = '0;
    stat_idx[ChanWidth-1:0] = stat_chan_i;
    chg_clr_same = chg_clr[stat_idx];
    chg_d = chg_q & ~chg_clr;
    if (chg_set) begin
      chg_d[stat_idx] = 1'b1;
    end
    if (stat_valid_i) begin
      stat_d[stat_chan_i] = stat_i;
    end
    evt_d = chg_set && ien_q[stat_idx] && (!chg_q[stat_idx] || chg_clr_same);
    // Channels beyond NC have no change or enable bit.
    for (int unsigned c = NC; c < ChgWords * 32; c++) begin
      chg_d[c] = 1'b0;
      ien_d[c] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------------------------
  `ACG_FF(cmd_state_q, cmd_state_d, CmdIdle, clk_i, rst_ni)
  `ACG_FF(cmd_op_q, cmd_op_d, LockCmdNone, clk_i, rst_ni)
  `ACG_FF(cmd_chan_q, cmd_chan_d, '0, clk_i, rst_ni)
  `ACG_FF(busy_q, busy_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(refused_q, refused_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(done_q, done_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(stg_ctrl_q, stg_ctrl_d, RstStgCtrl, clk_i, rst_ni)
  `ACG_FF(stg_sym_q, stg_sym_d, RstStgSym, clk_i, rst_ni)
  `ACG_FF(stg_cn0_q, stg_cn0_d, RstStgCn0, clk_i, rst_ni)
  `ACG_FF(stg_corr_q, stg_corr_d, '0, clk_i, rst_ni)
  `ACG_FF(rb_q, rb_d, '0, clk_i, rst_ni)
  `ACG_FF(k1_q, k1_d, RstK1, clk_i, rst_ni)
  `ACG_FF(k2_q, k2_d, RstK2, clk_i, rst_ni)
  `ACG_FF(cnt_q, cnt_d, RstCnt, clk_i, rst_ni)
  `ACG_FF(cn0_cfg_q, cn0_cfg_d, RstCn0Cfg, clk_i, rst_ni)
  `ACG_FF(cl_thr_q, cl_thr_d, RstClThr, clk_i, rst_ni)
  `ACG_FF(bsync_q, bsync_d, RstBsyncCfg, clk_i, rst_ni)
  `ACG_FF(flock_q, flock_d, RstFlockCfg, clk_i, rst_ni)
  `ACG_FF(irq_mask_q, irq_mask_d, RstIrqMask, clk_i, rst_ni)
  `ACG_FF(epochs_q, epochs_d, '0, clk_i, rst_ni)
  `ACG_FF(stat_q, stat_d, '0, clk_i, rst_ni)
  `ACG_FF(chg_q, chg_d, '0, clk_i, rst_ni)
  `ACG_FF(ien_q, ien_d, '0, clk_i, rst_ni)
  `ACG_FF(evt_q, evt_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(rsp_valid_q, rsp_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(rsp_q, rsp_d, '0, clk_i, rst_ni)

  // Fields of the read words that LOCK_RB does not show.
  logic unused_rd;

  assign unused_rd = ^{rd_pc_i, rd_fr_i, rd_sr_i};

  for (genvar c = 0; c < NC; c++) begin : gen_stat_code_lock
    assign stat_code_lock_o[c] = stat_q[c].code_lock;
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;
  assign evt_lock_o      = evt_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_channels, NC <= 256)

`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(busy_matches_state, busy_q == (cmd_state_q != CmdIdle), clk_i, rst_ni)
  `ACG_ASSERT(act_only_when_empty, (cmd_wr_o || cmd_rd_o || cmd_mark_o) |-> act_ok_i, clk_i, rst_ni)
  `ACG_ASSERT(stat_chan_range, stat_valid_i |-> (32'(stat_chan_i) < NC), clk_i, rst_ni)
  `ACG_ASSERT(req_known, reg_req_valid_i |-> !$isunknown(reg_req_i), clk_i, rst_ni)
`endif

endmodule
