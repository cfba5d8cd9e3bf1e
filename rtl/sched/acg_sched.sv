// Channel scheduler of one correlator lane: run state, read pointers and EDF slot grants.
//
// Function: local channel k (global k*num_lanes + LaneIdx) keeps its control state in flops
// (acg_sched_chan) and its read index, epoch length and late count in two RAMs per lane. A
// slot normally runs one whole epoch: a channel is granted once the samples of its epoch are
// written, by the length of its last whole epoch, or once its slack falls below the urgency
// threshold. The selection (acg_sched_pick) takes the earliest EDF key, the channel's epoch
// end in core-clock time (acg_sched_key); the grant check (acg_sched_grant) confirms the winner
// against its RAM word. Commands run in acg_sched_cmd. A slot end reads the channel's word on
// arrival and writes it back three cycles later. Power control: drain_i holds channels at epoch
// boundaries and refuses START, parked_o reports the lane parked, park_stop_i stops every
// running channel in ChanQuiesced (doc/units/sched.rst).
// Latency: a slot end to the channel's new key: 3 + 5 cycles plus read-port waits; a due key
// to slot_grant_valid_o: tree stages + 4 cycles; a grant every 4 cycles at most.
// Handshakes: host_cmd, ram_cmd and slot_grant are valid/ready; slot_done, ram_rdback,
// loop_upd and park_stop_i are one-cycle pulses with no back-pressure; drain_i is a level.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type host_cmd_t = logic,  // register file -> scheduler
  parameter type readback_t = logic,  // READ result
  parameter type chan_ram_cmd_t = logic,  // scheduler -> channel RAM
  parameter type chan_rdback_t = logic,  // channel RAM -> scheduler
  parameter type slot_grant_t = logic,  // scheduler -> lane
  parameter type slot_done_t = logic,  // lane -> scheduler
  parameter type band_status_t = logic,  // sample buffer -> readers
  parameter type loop_upd_t = logic,  // loop engine -> channel RAM
  parameter int unsigned LaneIdx = 0,  // lane served
  parameter int unsigned TreeLevelsPerStage = 2,  // EDF comparator levels per cycle
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumBands = Cfg.num_bands,
  localparam int unsigned DecimWidth = 6  // decimation factor D of a band
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Host channel commands (register file)
  input logic host_cmd_valid_i,  // command offered
  output logic host_cmd_ready_o,  // command taken
  input host_cmd_t host_cmd_i,  // command and staging
  output logic host_cmd_done_o,  // pulse: completed
  output logic host_cmd_refused_o,  // pulse: refused
  output logic readback_valid_o,  // pulse: READ result
  output readback_t readback_o,  // READ result
  // Channel state RAM command port (lane)
  output logic ram_cmd_valid_o,  // RAM command offered
  input logic ram_cmd_ready_i,  // RAM takes it
  output chan_ram_cmd_t ram_cmd_o,  // RAM command
  input logic ram_rdback_valid_i,  // pulse: READ answer
  input chan_rdback_t ram_rdback_i,  // context summary
  // Slots (lane)
  output logic slot_grant_valid_o,  // grant offered
  input logic slot_grant_ready_i,  // lane takes it
  output slot_grant_t slot_grant_o,  // channel, start, length
  input logic slot_done_valid_i,  // pulse: a slot ended
  input slot_done_t slot_done_i,  // where and why
  output logic slot_granted_o,  // pulse: grant taken
  // Loop updates accepted by the lane's channel RAM (observed)
  input logic loop_upd_valid_i,  // pulse: update stored
  input loop_upd_t loop_upd_i,  // channel, target epoch
  // Bands (sample buffers and front end)
  input band_status_t [NumBands-1:0] band_status_i,  // running, write index
  input logic [NumBands-1:0][DecimWidth-1:0] band_decim_i,  // decimation factor D
  // Memory codes (register file)
  input logic [Cfg.mcode_slots-1:0] mcode_loaded_i,  // slot written since reset
  // Handover pool (acquisition)
  input logic [NumLocal-1:0] ho_pool_i,  // local channel may be handed over
  // Power control
  input logic drain_i = 1'b0,  // level: no slot opens an epoch
  output logic parked_o,  // level: lane parked
  input logic park_stop_i = 1'b0,  // pulse: running channels to ChanQuiesced
  // Status and events (register file)
  output acg_pkg::chan_state_e [NumLocal-1:0] chan_state_o,  // per local channel
  output logic evt_overrun_o,  // pulse: overrun
  output logic evt_cfg_error_o  // pulse: config error
);

  import acg_pkg::*;

  localparam int unsigned LocalIdxWidth = $clog2(NumLocal);
  localparam int unsigned LaneBits = $clog2(Cfg.num_lanes);
  localparam int unsigned L = Cfg.lane_samples;
  localparam int unsigned LogL = $clog2(L);
  localparam int unsigned EpochLsbWidth = 3;  // loop gate: epochs a channel can wait for
  localparam int unsigned KeyWidth = 16;
  localparam int unsigned KeyUnitLog2 = 8;  // 256 core cycles per key unit
  localparam int unsigned EpochLenWidth = 20;  // epoch length and progress, samples
  localparam int unsigned LateWidth = 32;
  localparam int unsigned RunCountWidth = 2;  // band stops and starts between check and effect
  // Samples a channel may lag the writer, and the urgency threshold (a quarter buffer).
  localparam int unsigned BufWindow = 8 * Cfg.sbuf_words - SbufGuardSamples;
  localparam int unsigned UrgentSamples = 8 * Cfg.sbuf_words / 4;
  localparam int unsigned NeedLate = (BufWindow - UrgentSamples) / L;
  localparam int unsigned NeedMax = (NeedLate < SlotGroupsMax) ? NeedLate : SlotGroupsMax;

  typedef logic [LocalIdxWidth-1:0] local_idx_t;
  typedef logic [EpochLenWidth-1:0] ep_len_t;
  typedef logic [SlotGroupsWidth-1:0] groups_t;

  // Pointer RAM word of a channel (doc/units/sched.rst, "Per-channel state").
  typedef struct packed {
    sample_idx_t next_idx;   // first sample of the next slot
    groups_t     need;       // groups to wait for before the next slot
    ep_len_t     ep_acc;     // samples read in the current epoch
    ep_len_t     ep_len;     // length of the last whole epoch
    logic        bnd_seen;   // the current epoch began at a boundary
    logic        len_known;  // ep_len holds a whole epoch
  } ptr_word_t;

  // ---- Bands ---------------------------------------------------------------------------------
  logic        [ NumBands-1:0]                    band_run_q;
  sample_idx_t [ NumBands-1:0]                    band_wr_idx_q;
  logic        [ NumBands-1:0][   DecimWidth-1:0] band_decim_q;
  logic        [ NumBands-1:0]                    band_prev_q;
  logic        [ NumBands-1:0]                    band_stop;
  logic        [ NumBands-1:0]                    band_start;
  logic        [ NumBands-1:0][RunCountWidth-1:0] band_runs_q;  // stops and starts, modulo 4

  // ---- Channels ------------------------------------------------------------------------------
  chan_state_e [ NumLocal-1:0]                    chan_state;
  logic        [ NumLocal-1:0]                    chan_in_flight;
  logic        [ NumLocal-1:0]                    chan_band;
  logic        [ NumLocal-1:0]                    chan_gate_closed;
  logic        [ NumLocal-1:0]                    chan_parked;
  logic        [ NumLocal-1:0]                    chan_late_valid;
  logic        [ NumLocal-1:0][     KeyWidth-1:0] chan_key;
  logic        [ NumLocal-1:0]                    chan_key_valid;
  logic        [ NumLocal-1:0]                    chan_rekey;
  logic        [ NumLocal-1:0]                    chan_keying;
  logic        [ NumLocal-1:0]                    chan_elig;
  logic        [ NumLocal-1:0]                    chan_pick;
  logic        [ NumLocal-1:0]                    chan_lost_evt;
  logic        [ NumLocal-1:0]                    ptr_init_d;
  logic        [ NumLocal-1:0]                    ptr_init_q;  // the pointer word was written

  // ---- Event vectors -------------------------------------------------------------------------
  local_idx_t                                     done_idx;
  logic        [ NumLocal-1:0]                    done_hit;
  logic        [ NumLocal-1:0]                    wb_hit;
  logic        [ NumLocal-1:0]                    eff_hit;
  logic        [ NumLocal-1:0]                    upd_hit;
  logic        [ NumLocal-1:0]                    start_wb_hit;
  logic        [ NumLocal-1:0]                    check_hit;
  logic        [ NumLocal-1:0]                    grant_hit;
  logic        [ NumLocal-1:0]                    late_hit;
  logic        [ NumLocal-1:0]                    recheck_hit;
  logic        [ NumLocal-1:0]                    pick_hit;
  logic        [ NumLocal-1:0]                    key_wr_hit;
  logic        [ NumLocal-1:0]                    sweep_hit;
  logic        [ KeyWidth-1:0]                    key_wr;
  logic        [ KeyWidth-1:0]                    sweep_key;
  logic        [ KeyWidth-1:0]                    now_key;

  // ---- Command engine ------------------------------------------------------------------------
  logic                                           eff_start;
  logic                                           eff_stop;
  logic                                           eff_stop_pend;
  logic                                           eff_cfg_error;
  local_idx_t                                     eff_idx;
  sample_idx_t                                    eff_start_idx;
  logic                                           eff_band;
  logic                                           eff_loop_closed;
  logic                                           block_grant;

  // ---- RAM ports -----------------------------------------------------------------------------
  logic                                           rd_req;
  local_idx_t                                     rd_addr;
  ptr_word_t                                      ptr_rd_data;
  logic        [LateWidth-1:0]                    late_rd_data;
  logic                                           ptr_wr;
  local_idx_t                                     ptr_wr_addr;
  ptr_word_t                                      ptr_wr_data;
  logic                                           late_wr;
  local_idx_t                                     late_wr_idx;
  logic        [LateWidth-1:0]                    late_wr_data;
  logic                                           cmd_rd_req;
  logic                                           cmd_rd_gnt;
  logic                                           chk_rd_req;
  local_idx_t                                     chk_rd_idx;
  logic                                           chk_rd_gnt;
  logic                                           key_rd_req;
  local_idx_t                                     key_rd_idx;
  logic                                           key_rd_gnt;
  logic                                           cmd_rd_ptr_ok_q;
  logic                                           cmd_rd_late_ok_q;

  // ---- Selection and grant -------------------------------------------------------------------
  logic                                           win_valid;
  local_idx_t                                     win_idx;
  logic        [ KeyWidth-1:0]                    win_key;
  logic                                           chk_busy;

  // ---- Slot-end path -------------------------------------------------------------------------
  logic                                           s1_valid_q;
  local_idx_t                                     s1_idx_q;
  sample_idx_t                                    s1_next_q;
  logic                                           s1_closed_q;
  logic                                           s2_valid_q;
  local_idx_t                                     s2_idx_q;
  sample_idx_t                                    s2_next_q;
  logic                                           s2_closed_q;
  ep_len_t                                        s2_slot_len_q;
  ptr_word_t                                      s2_old_q;
  logic                                           s3_valid_q;
  local_idx_t                                     s3_idx_q;
  ptr_word_t                                      s3_word_q;
  ptr_word_t                                      s3_word_d;
  ep_len_t                                        s1_slot_len;
  groups_t                                        s3_need;
  logic                                           slot_path_busy;

  // ---- START write ---------------------------------------------------------------------------
  logic                                           start_pend_q;
  logic                                           start_pend_d;
  local_idx_t                                     start_idx_q;
  sample_idx_t                                    start_next_q;
  logic                                           start_write;

  // ---- Events and power ----------------------------------------------------------------------
  logic                                           evt_overrun_d;
  logic                                           evt_overrun_q;
  logic                                           evt_cfg_error_d;
  logic                                           evt_cfg_error_q;
  logic                                           parked_d;
  logic                                           parked_q;
  logic                                           unused_upd;

  // ---------------------------------------------------------------------------------------------
  // Band inputs, registered once for all channels; stops, starts and the run count
  // ---------------------------------------------------------------------------------------------
  for (genvar band = 0; band < NumBands; band++) begin : gen_band
    `ACG_FF(band_run_q[band], band_status_i[band].running, 1'b0, clk_i, rst_ni)
    `ACG_FF(band_wr_idx_q[band], band_status_i[band].wr_idx, '0, clk_i, rst_ni)
    `ACG_FF(band_decim_q[band], band_decim_i[band], '0, clk_i, rst_ni)
    `ACG_FF(band_prev_q[band], band_run_q[band], 1'b0, clk_i, rst_ni)
    `ACG_FFL(band_runs_q[band], band_runs_q[band] + 1'b1, band_stop[band] || band_start[band], '0,
             clk_i, rst_ni)
  end

  // Seen one cycle after band_run_q moves: no grant follows a stop (the selection already reads
  // the stopped band_run_q).
  always_comb begin : band_edges
    band_stop  = band_prev_q & ~band_run_q;
    band_start = ~band_prev_q & band_run_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Event decode: channel c runs on lane c mod num_lanes at local index c / num_lanes
  // ---------------------------------------------------------------------------------------------
  assign done_idx = local_idx_t'(slot_done_i.chan >> LaneBits);
  assign unused_upd = (^loop_upd_i.target_epoch[EpochIdxWidth-1:EpochLsbWidth])
                    ^ (^loop_upd_i.code_rate) ^ (^loop_upd_i.carr_rate) ^ (^loop_upd_i.gen);

  always_comb begin : event_decode
    done_hit                                         = '0;
    wb_hit                                           = '0;
    eff_hit                                          = '0;
    upd_hit                                          = '0;
    start_wb_hit                                     = '0;
    done_hit[done_idx]                               = slot_done_valid_i;
    wb_hit[s3_idx_q]                                 = s3_valid_q;
    eff_hit[eff_idx]                                 = 1'b1;
    upd_hit[local_idx_t'(loop_upd_i.chan>>LaneBits)] = loop_upd_valid_i;
    start_wb_hit[start_idx_q]                        = start_write;
  end

  // ---------------------------------------------------------------------------------------------
  // Per-channel control state
  // ---------------------------------------------------------------------------------------------
  acg_sched_chan #(
    .Cfg          (Cfg),
    .KeyWidth     (KeyWidth),
    .EpochLsbWidth(EpochLsbWidth)
  ) u_chan (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .band_run_i       (band_run_q),
    .band_stop_i      (band_stop),
    .band_start_i     (band_start),
    .drain_i          (drain_i),
    .park_stop_i      (park_stop_i),
    .done_hit_i       (done_hit),
    .done_closed_i    (slot_done_i.epoch_closed),
    .done_overrun_i   (slot_done_i.overrun),
    .done_cfg_error_i (slot_done_i.cfg_error),
    .wb_hit_i         (wb_hit),
    .check_hit_i      (check_hit),
    .grant_hit_i      (grant_hit),
    .late_hit_i       (late_hit),
    .recheck_hit_i    (recheck_hit),
    .pick_hit_i       (pick_hit),
    .key_wr_hit_i     (key_wr_hit),
    .key_wr_i         (key_wr),
    .sweep_hit_i      (sweep_hit),
    .sweep_key_i      (sweep_key),
    .start_wb_hit_i   (start_wb_hit),
    .eff_hit_i        (eff_hit),
    .eff_start_i      (eff_start),
    .eff_stop_i       (eff_stop),
    .eff_stop_pend_i  (eff_stop_pend),
    .eff_cfg_error_i  (eff_cfg_error),
    .eff_band_i       (eff_band),
    .eff_loop_closed_i(eff_loop_closed),
    .upd_hit_i        (upd_hit),
    .upd_target_i     (loop_upd_i.target_epoch[EpochLsbWidth-1:0]),
    .state_o          (chan_state),
    .in_flight_o      (chan_in_flight),
    .band_o           (chan_band),
    .gate_closed_o    (chan_gate_closed),
    .parked_o         (chan_parked),
    .late_valid_o     (chan_late_valid),
    .key_o            (chan_key),
    .key_valid_o      (chan_key_valid),
    .rekey_o          (chan_rekey),
    .keying_o         (chan_keying),
    .elig_o           (chan_elig),
    .pick_o           (chan_pick),
    .lost_evt_o       (chan_lost_evt)
  );

  // ---------------------------------------------------------------------------------------------
  // RAMs: read port priority slot end > READ > grant check > key pipeline
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_arbiter
    cmd_rd_gnt = cmd_rd_req && !slot_done_valid_i;
    chk_rd_gnt = chk_rd_req && !slot_done_valid_i && !cmd_rd_req;
    key_rd_gnt = key_rd_req && !slot_done_valid_i && !cmd_rd_req && !chk_rd_req;
    rd_req     = slot_done_valid_i || cmd_rd_req || chk_rd_req || key_rd_req;
    if (slot_done_valid_i) begin
      rd_addr = done_idx;
    end else if (cmd_rd_req) begin
      rd_addr = eff_idx;
    end else if (chk_rd_req) begin
      rd_addr = chk_rd_idx;
    end else begin
      rd_addr = key_rd_idx;
    end
  end

  // A READ of a channel whose words were never written reads zeros.
  `ACG_FFL(cmd_rd_ptr_ok_q, ptr_init_q[eff_idx], cmd_rd_gnt, 1'b0, clk_i, rst_ni)
  `ACG_FFL(cmd_rd_late_ok_q, chan_late_valid[eff_idx], cmd_rd_gnt, 1'b0, clk_i, rst_ni)

  // Pointer RAM writes: the slot end first, a START's initial word when the port is free.
  always_comb begin : ptr_write
    start_write = start_pend_q && !s3_valid_q;
    ptr_wr      = s3_valid_q || start_pend_q;
    ptr_wr_addr = s3_valid_q ? s3_idx_q : start_idx_q;
    if (s3_valid_q) begin
      ptr_wr_data      = s3_word_q;
      ptr_wr_data.need = s3_need;
    end else begin
      ptr_wr_data          = '0;
      ptr_wr_data.next_idx = start_next_q;
      ptr_wr_data.need     = groups_t'(SlotGroupsMin);
    end
  end

  acg_ram_2p #(
    .Words    (NumLocal),
    .DataWidth($bits(ptr_word_t))
  ) u_ptr_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (rd_req),
    .rd_addr_i(rd_addr),
    .rd_data_o(ptr_rd_data),
    .wr_req_i (ptr_wr),
    .wr_addr_i(ptr_wr_addr),
    .wr_data_i(ptr_wr_data),
    .wr_mask_i(1'b1)
  );

  acg_ram_2p #(
    .Words    (NumLocal),
    .DataWidth(LateWidth)
  ) u_late_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (rd_req),
    .rd_addr_i(rd_addr),
    .rd_data_o(late_rd_data),
    .wr_req_i (late_wr),
    .wr_addr_i(late_wr_idx),
    .wr_data_i(late_wr_data),
    .wr_mask_i(1'b1)
  );

  always_comb begin : ptr_init
    ptr_init_d = ptr_init_q;
    if (start_write) begin
      ptr_init_d[start_idx_q] = 1'b1;
    end
  end

  `ACG_FF(ptr_init_q, ptr_init_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Slot-end path: S0 read on arrival, S1 slot length, S2 epoch progress, S3 need and write
  // ---------------------------------------------------------------------------------------------
  `ACG_FF(s1_valid_q, slot_done_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(s1_idx_q, done_idx, slot_done_valid_i, clk_i)
  `ACG_FFLNR(s1_next_q, slot_done_i.next_idx, slot_done_valid_i, clk_i)
  `ACG_FFLNR(s1_closed_q, slot_done_i.epoch_closed, slot_done_valid_i, clk_i)

  // A slot is shorter than 2^EpochLenWidth samples, so the low bits give its length.
  assign s1_slot_len = s1_next_q[EpochLenWidth-1:0] - ptr_rd_data.next_idx[EpochLenWidth-1:0];

  `ACG_FF(s2_valid_q, s1_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(s2_idx_q, s1_idx_q, s1_valid_q, clk_i)
  `ACG_FFLNR(s2_next_q, s1_next_q, s1_valid_q, clk_i)
  `ACG_FFLNR(s2_closed_q, s1_closed_q, s1_valid_q, clk_i)
  `ACG_FFLNR(s2_slot_len_q, s1_slot_len, s1_valid_q, clk_i)
  `ACG_FFLNR(s2_old_q, ptr_rd_data, s1_valid_q, clk_i)

  // The epoch's length is the sum of its slots; it is kept only for an epoch that began at a
  // boundary (the first epoch after START is partial).
  always_comb begin : epoch_progress
    logic    [EpochLenWidth:0] acc_sum;
    ep_len_t                   acc_sat;
    acc_sum = (EpochLenWidth + 1)'(s2_old_q.ep_acc) + (EpochLenWidth + 1)'(s2_slot_len_q);
    acc_sat = acc_sum[EpochLenWidth] ? '1 : acc_sum[EpochLenWidth-1:0];
    s3_word_d = s2_old_q;
    s3_word_d.next_idx = s2_next_q;
    if (s2_closed_q) begin
      if (s2_old_q.bnd_seen) begin
        s3_word_d.ep_len    = acc_sat;
        s3_word_d.len_known = 1'b1;
      end
      s3_word_d.bnd_seen = 1'b1;
      s3_word_d.ep_acc   = '0;
    end else begin
      s3_word_d.ep_acc = acc_sat;
    end
  end

  `ACG_FF(s3_valid_q, s2_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(s3_idx_q, s2_idx_q, s2_valid_q, clk_i)
  `ACG_FFLNR(s3_word_q, s3_word_d, s2_valid_q, clk_i)

  // need = clamp(ceil((rem + L + ep_len / 256) / L), SlotGroupsMin, NeedMax).
  always_comb begin : need_groups
    ep_len_t                     rem;
    logic    [EpochLenWidth+1:0] wait_samples;
    logic    [EpochLenWidth+1:0] wait_groups;
    rem = '0;
    if (s3_word_q.len_known && (s3_word_q.ep_len > s3_word_q.ep_acc)) begin
      rem = s3_word_q.ep_len - s3_word_q.ep_acc;
    end
    wait_samples = (EpochLenWidth + 2)'(rem) + (EpochLenWidth + 2)'(2 * L - 1)
                 + (EpochLenWidth + 2)'(s3_word_q.ep_len >> 8);
    wait_groups = wait_samples >> LogL;
    if (wait_groups < (EpochLenWidth + 2)'(SlotGroupsMin)) begin
      s3_need = groups_t'(SlotGroupsMin);
    end else if (wait_groups > (EpochLenWidth + 2)'(NeedMax)) begin
      s3_need = groups_t'(NeedMax);
    end else begin
      s3_need = groups_t'(wait_groups);
    end
  end

  assign slot_path_busy = slot_done_valid_i || s1_valid_q || s2_valid_q || s3_valid_q
                       || start_pend_q;

  // ---------------------------------------------------------------------------------------------
  // START: the channel's initial pointer word, written when the port is free
  // ---------------------------------------------------------------------------------------------
  assign start_pend_d = eff_start || (start_pend_q && !start_write);

  `ACG_FF(start_pend_q, start_pend_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(start_idx_q, eff_idx, eff_start, clk_i)
  `ACG_FFLNR(start_next_q, eff_start_idx, eff_start, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Keys, selection and grant check
  // ---------------------------------------------------------------------------------------------
  acg_sched_key #(
    .Cfg        (Cfg),
    .ptr_word_t (ptr_word_t),
    .KeyWidth   (KeyWidth),
    .KeyUnitLog2(KeyUnitLog2),
    .NeedLate   (NeedLate),
    .DecimWidth (DecimWidth)
  ) u_key (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .band_wr_idx_i(band_wr_idx_q),
    .band_start_i (band_start),
    .band_decim_i (band_decim_q),
    .rekey_i      (chan_rekey),
    .keying_i     (chan_keying),
    .gate_closed_i(chan_gate_closed),
    .band_i       (chan_band),
    .key_valid_i  (chan_key_valid),
    .key_i        (chan_key),
    .rd_req_o     (key_rd_req),
    .rd_idx_o     (key_rd_idx),
    .rd_gnt_i     (key_rd_gnt),
    .rd_data_i    (ptr_rd_data),
    .now_key_o    (now_key),
    .pick_hit_o   (pick_hit),
    .key_wr_hit_o (key_wr_hit),
    .key_wr_o     (key_wr),
    .sweep_hit_o  (sweep_hit),
    .sweep_key_o  (sweep_key)
  );

  acg_sched_pick #(
    .Cfg               (Cfg),
    .KeyWidth          (KeyWidth),
    .TreeLevelsPerStage(TreeLevelsPerStage)
  ) u_pick (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pick_i     (chan_pick),
    .band_i     (chan_band),
    .key_i      (chan_key),
    .win_valid_o(win_valid),
    .win_idx_o  (win_idx),
    .win_key_o  (win_key)
  );

  acg_sched_grant #(
    .Cfg         (Cfg),
    .ptr_word_t  (ptr_word_t),
    .slot_grant_t(slot_grant_t),
    .LaneIdx     (LaneIdx),
    .KeyWidth    (KeyWidth),
    .NeedLate    (NeedLate),
    .LateWidth   (LateWidth)
  ) u_grant (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .win_valid_i       (win_valid),
    .win_idx_i         (win_idx),
    .win_key_i         (win_key),
    .now_key_i         (now_key),
    .elig_i            (chan_elig),
    .state_i           (chan_state),
    .gate_closed_i     (chan_gate_closed),
    .late_valid_i      (chan_late_valid),
    .band_i            (chan_band),
    .band_wr_idx_i     (band_wr_idx_q),
    .block_grant_i     (block_grant),
    .check_hit_o       (check_hit),
    .grant_hit_o       (grant_hit),
    .late_hit_o        (late_hit),
    .recheck_hit_o     (recheck_hit),
    .busy_o            (chk_busy),
    .rd_req_o          (chk_rd_req),
    .rd_idx_o          (chk_rd_idx),
    .rd_gnt_i          (chk_rd_gnt),
    .ptr_data_i        (ptr_rd_data),
    .late_data_i       (late_rd_data),
    .late_wr_o         (late_wr),
    .late_wr_idx_o     (late_wr_idx),
    .late_wr_data_o    (late_wr_data),
    .slot_grant_valid_o(slot_grant_valid_o),
    .slot_grant_ready_i(slot_grant_ready_i),
    .slot_grant_o      (slot_grant_o),
    .slot_granted_o    (slot_granted_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Host command engine
  // ---------------------------------------------------------------------------------------------
  acg_sched_cmd #(
    .Cfg           (Cfg),
    .host_cmd_t    (host_cmd_t),
    .readback_t    (readback_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .LaneIdx       (LaneIdx),
    .RunCountWidth (RunCountWidth),
    .LateWidth     (LateWidth)
  ) u_cmd (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .host_cmd_valid_i  (host_cmd_valid_i),
    .host_cmd_ready_o  (host_cmd_ready_o),
    .host_cmd_i        (host_cmd_i),
    .host_cmd_done_o   (host_cmd_done_o),
    .host_cmd_refused_o(host_cmd_refused_o),
    .readback_valid_o  (readback_valid_o),
    .readback_o        (readback_o),
    .ram_cmd_valid_o   (ram_cmd_valid_o),
    .ram_cmd_ready_i   (ram_cmd_ready_i),
    .ram_cmd_o         (ram_cmd_o),
    .ram_rdback_valid_i(ram_rdback_valid_i),
    .ram_rdback_i      (ram_rdback_i),
    .chan_state_i      (chan_state),
    .chan_in_flight_i  (chan_in_flight),
    .chan_keying_i     (chan_keying),
    .slot_path_busy_i  (slot_path_busy),
    .mcode_loaded_i    (mcode_loaded_i),
    .ho_pool_i         (ho_pool_i),
    .drain_i           (drain_i),
    .band_runs_i       (band_runs_q),
    .band_edge_i       (band_stop | band_start),
    .rd_req_o          (cmd_rd_req),
    .rd_gnt_i          (cmd_rd_gnt),
    .rd_next_idx_i     (cmd_rd_ptr_ok_q ? ptr_rd_data.next_idx : '0),
    .rd_late_i         (cmd_rd_late_ok_q ? late_rd_data : '0),
    .eff_start_o       (eff_start),
    .eff_stop_o        (eff_stop),
    .eff_stop_pend_o   (eff_stop_pend),
    .eff_cfg_error_o   (eff_cfg_error),
    .eff_idx_o         (eff_idx),
    .eff_start_idx_o   (eff_start_idx),
    .eff_band_o        (eff_band),
    .eff_loop_closed_o (eff_loop_closed),
    .block_grant_o     (block_grant)
  );

  // ---------------------------------------------------------------------------------------------
  // Events, status and power
  // ---------------------------------------------------------------------------------------------
  always_comb begin : events
    evt_overrun_d   = (slot_done_valid_i && slot_done_i.overrun) || (|chan_lost_evt);
    evt_cfg_error_d = (slot_done_valid_i && slot_done_i.cfg_error) || eff_cfg_error;
    parked_d        = (&chan_parked) && !chk_busy && !slot_grant_valid_o && !slot_path_busy;
  end

  `ACG_FF(evt_overrun_q, evt_overrun_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(evt_cfg_error_q, evt_cfg_error_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(parked_q, parked_d, 1'b0, clk_i, rst_ni)

  assign evt_overrun_o   = evt_overrun_q;
  assign evt_cfg_error_o = evt_cfg_error_q;
  assign chan_state_o    = chan_state;
  assign parked_o        = parked_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane, LaneIdx < Cfg.num_lanes)
  `ACG_ASSERT_INIT(check_local_channels, (NumLocal >= 2) && ((NumLocal & (NumLocal - 1)) == 0))
  `ACG_ASSERT_INIT(check_lanes_pow2, (Cfg.num_lanes & (Cfg.num_lanes - 1)) == 0)
  `ACG_ASSERT_INIT(check_need, (NeedMax >= SlotGroupsMin) && (NeedLate >= NeedMax))
  `ACG_ASSERT_INIT(check_slot_len, SlotGroupsMax * L < (1 << EpochLenWidth))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(slot_done_valid_known, !$isunknown(slot_done_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(loop_upd_valid_known, !$isunknown(loop_upd_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(power_known, !$isunknown({drain_i, park_stop_i}), clk_i, rst_ni)
  if (Cfg.num_lanes > 1) begin : gen_check_lane
    `ACG_ASSUME(done_lane,
                slot_done_valid_i |-> (32'(slot_done_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx,
                clk_i, rst_ni)
    `ACG_ASSUME(loop_upd_lane,
                loop_upd_valid_i |-> (32'(loop_upd_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx, clk_i,
                rst_ni)
  end
  // Time tags are monotonic: a slot never moves the read index backwards (modulo 2^48).
  sample_idx_t done_advance;

  assign done_advance = s1_next_q - ptr_rd_data.next_idx;

  `ACG_ASSUME(done_index_forward, s1_valid_q |-> !done_advance[SampleIdxWidth-1], clk_i, rst_ni)
  // One slot in flight per channel: a grant goes to a channel with none.
  `ACG_ASSERT(grant_not_in_flight, (grant_hit & chan_in_flight) == '0, clk_i, rst_ni)
  // The command engine acts on a channel only where no grant or slot end can meet it.
  `ACG_ASSERT(effect_no_grant, (eff_stop || eff_stop_pend) |-> (grant_hit == '0), clk_i, rst_ni)
  `ACG_ASSERT(effect_no_done, (eff_stop || eff_stop_pend) |-> !done_hit[eff_idx], clk_i, rst_ni)
  `ACG_ASSERT(start_not_in_flight, (eff_start || eff_cfg_error) |-> !chan_in_flight[eff_idx],
              clk_i, rst_ni)
  // A START's word is written before the next START (the check waits for it).
  `ACG_ASSERT(start_write_once, eff_start |-> !start_pend_q, clk_i, rst_ni)
  // Parked: nothing granted or in flight.
  `ACG_ASSERT(parked_idle, parked_o |-> $past((chan_in_flight == '0) && !chk_busy), clk_i, rst_ni)
  `ACG_COVER(cover_park_stop_parked, park_stop_i && parked_o, clk_i, rst_ni)
  `ACG_COVER(cover_back_to_back_done, s1_valid_q && slot_done_valid_i, clk_i, rst_ni)
`endif

endmodule
