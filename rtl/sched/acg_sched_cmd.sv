// Channel command engine of one lane's scheduler: START, HANDOVER, STOP, SHADOW and READ.
//
// Function: takes one command at a time, checks it against the channel's run state and, for
// START, the configuration rules of the specification, then drives the channel RAM command
// port and tells acg_sched which per-channel change to make (the eff_* strobes).
// START: legal -> ChanRamStart, then the channel becomes ChanStarting; illegal configuration ->
// ChanCfgError with a configuration-error event, answered as done (a memory-code slot not
// loaded since reset is illegal, like one beyond mcode_slots). HANDOVER (acquisition) is a
// START also refused when the channel's handover pool bit is clear at the check. STOP: no slot
// in flight: idle at once, otherwise at the end of its slot. SHADOW -> ChanRamShadow.
// READ -> ChanRamRead, then the readback (the read index and late count from the scheduler's
// RAMs, read in the check). A command that breaks a run-state rule, an unknown operation, a
// SHADOW with illegal NCO or profile values, a START or HANDOVER while drain_i is high, and a
// START whose band stopped or started between its check and its RAM handshake are refused.
// A command waits in its check while a slot end of the lane or a START's word is being written
// back, a START of a stopped channel also while its key is computed; never for the grant check.
// Latency: the command is checked the cycle after its transfer; done or refused is a one-cycle
// pulse one cycle after the command took effect (RAM handshake, readback, or slot end for a
// STOP of a running slot), so the new run state is visible together with the pulse.
// Handshakes: host_cmd and ram_cmd are valid/ready; host_cmd_ready_o is high only when idle;
// ram_rdback is a one-cycle pulse answering ChanRamRead.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_cmd #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type host_cmd_t = logic,  // register file -> scheduler
  parameter type readback_t = logic,  // READ result
  parameter type chan_ram_cmd_t = logic,  // scheduler -> channel RAM
  parameter type chan_rdback_t = logic,  // channel RAM -> scheduler
  parameter int unsigned LaneIdx = 0,  // lane served
  parameter int unsigned RunCountWidth = 2,  // band stop and start count bits
  parameter int unsigned LateWidth = 32,  // late-update count bits
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned LocalIdxWidth = $clog2(NumLocal)
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Host commands
  input logic host_cmd_valid_i,  // command offered
  output logic host_cmd_ready_o,  // engine idle
  input host_cmd_t host_cmd_i,  // command and staging
  output logic host_cmd_done_o,  // pulse: completed
  output logic host_cmd_refused_o,  // pulse: refused
  output logic readback_valid_o,  // pulse, with done
  output readback_t readback_o,  // READ result
  // Channel RAM command port
  output logic ram_cmd_valid_o,  // RAM command offered
  input logic ram_cmd_ready_i,  // RAM takes it
  output chan_ram_cmd_t ram_cmd_o,  // RAM command
  input logic ram_rdback_valid_i,  // pulse: context summary
  input chan_rdback_t ram_rdback_i,  // context summary
  // Per-channel state (flops of acg_sched)
  input acg_pkg::chan_state_e [NumLocal-1:0] chan_state_i,  // run state
  input logic [NumLocal-1:0] chan_in_flight_i,  // slot granted, not written back
  input logic [NumLocal-1:0] chan_keying_i,  // in the key pipeline
  input logic slot_path_busy_i,  // a slot end is being written back
  input logic [Cfg.mcode_slots-1:0] mcode_loaded_i,  // memory-code slot written since reset
  input logic [NumLocal-1:0] ho_pool_i,  // channel may be taken by a handover
  input logic drain_i,  // power control: refuse START and HANDOVER
  input logic [Cfg.num_bands-1:0][RunCountWidth-1:0] band_runs_i,  // band stop and start count
  input logic [Cfg.num_bands-1:0] band_edge_i,  // band stop or start seen now
  // Scheduler RAMs (read index and late count of a READ)
  output logic rd_req_o,  // read wanted
  input logic rd_gnt_i,  // read this cycle
  input acg_pkg::sample_idx_t rd_next_idx_i,  // next cycle
  input logic [LateWidth-1:0] rd_late_i,  // next cycle
  // Per-channel changes, one-cycle strobes for channel eff_idx_o
  output logic eff_start_o,  // -> ChanStarting
  output logic eff_stop_o,  // -> ChanIdle now
  output logic eff_stop_pend_o,  // -> ChanIdle at slot end
  output logic eff_cfg_error_o,  // -> ChanCfgError
  output logic [LocalIdxWidth-1:0] eff_idx_o,  // local channel
  output acg_pkg::sample_idx_t eff_start_idx_o,  // START: first sample
  output logic eff_band_o,  // START: band
  output logic eff_loop_closed_o,  // START: loop gate on
  output logic block_grant_o  // no grant this cycle
);

  import acg_pkg::*;

  localparam int unsigned LaneBits = $clog2(Cfg.num_lanes);
  localparam int unsigned McodeSlotsMax = 32;  // slots the 5-bit mcode_slot field can name

  // Command engine states.
  typedef enum logic [2:0] {
    CmdIdle     = 3'd0,  // ready for a host command
    CmdCheck    = 3'd1,  // command registered: check it against the channel and act
    CmdRam      = 3'd2,  // channel RAM command offered, waiting for its handshake
    CmdReadback = 3'd3,  // ChanRamRead accepted, waiting for the context summary
    CmdStopWait = 3'd4   // STOP of a channel with a slot in flight: waiting for the slot end
  } cmd_state_e;

  cmd_state_e                       state_d;
  cmd_state_e                       state_q;
  host_cmd_t                        cmd_q;
  logic                             cmd_load;
  logic         [McodeSlotsMax-1:0] slot_loaded;
  logic         [LocalIdxWidth-1:0] cmd_idx;
  chan_state_e                      cur_state;
  logic                             cur_in_flight;
  logic                             hold;
  logic                             band_sel;
  logic         [RunCountWidth-1:0] runs_q;
  logic                             runs_moved;
  logic                             rd_latch_q;
  sample_idx_t                      rb_next_idx_q;
  logic         [    LateWidth-1:0] rb_late_q;
  logic                             startable;
  logic                             is_start;  // START or HANDOVER
  logic                             pool_refused;  // HANDOVER of a channel out of the pool
  logic                             shadowable;
  logic                             cfg_legal;
  logic                             range_legal;  // start values within their ranges
  logic                             src_legal;  // fields of the code source in use
  logic                             shadow_legal;
  logic                             done_d;
  logic                             done_q;
  logic                             refused_d;
  logic                             refused_q;
  logic                             rdback_load;
  logic                             rdback_valid_q;
  readback_t                        rdback_d;
  readback_t                        rdback_q;
  chan_ram_op_e                     ram_op;

  // ---------------------------------------------------------------------------------------------
  // Command register and the channel it names
  // ---------------------------------------------------------------------------------------------
  assign host_cmd_ready_o = (state_q == CmdIdle);
  assign cmd_load         = host_cmd_valid_i && host_cmd_ready_o;

  `ACG_FFLNR(cmd_q, host_cmd_i, cmd_load, clk_i)

  // Channel c runs on lane c mod num_lanes at local index c / num_lanes.
  assign cmd_idx       = LocalIdxWidth'(cmd_q.chan >> LaneBits);
  assign cur_state     = chan_state_i[cmd_idx];
  assign cur_in_flight = chan_in_flight_i[cmd_idx];
  // Slots beyond mcode_slots read as not loaded (and are refused by their index anyway).
  assign slot_loaded   = McodeSlotsMax'(mcode_loaded_i);
  // The check waits until what it reads is settled. A slot end in the write-back path changes
  // the run state before it clears the in-flight flag; a START's word waits for the slot end's
  // write. A key computed for a channel that has since stopped would be taken for the run a
  // START begins, with the pointer word of the run before. No grant is loaded while a command
  // is in its check, so only the slots already in flight can keep the path busy. The check
  // never waits for the grant check: a grant check of the same channel waits for this decision
  // (block_grant_o) and then finds the channel changed.
  assign hold          = slot_path_busy_i || (is_start && startable && chan_keying_i[cmd_idx]);
  assign band_sel      = (Cfg.num_bands > 1) ? cmd_q.cfg.band : 1'b0;
  // The band's run count moved since the check, or moves now: the START's time base is gone.
  assign runs_moved    = (band_runs_i[band_sel] != runs_q) || band_edge_i[band_sel];

  // ---------------------------------------------------------------------------------------------
  // Rules: run state, START configuration, SHADOW values
  // ---------------------------------------------------------------------------------------------
  always_comb begin : rules
    startable  = (cur_state == ChanIdle) || (cur_state == ChanOverrun)
              || (cur_state == ChanCfgError) || (cur_state == ChanQuiesced);
    is_start = (cmd_q.op == ChanCmdStart) || (cmd_q.op == ChanCmdHandover);
    // The pool bit is sampled in the check cycle: a host clear before it refuses the handover,
    // a clear after it applies to the channel's new run.
    pool_refused = (cmd_q.op == ChanCmdHandover) && !ho_pool_i[cmd_idx];
    shadowable = (cur_state == ChanStarting) || (cur_state == ChanRunning);
    // The specification's list, then the ranges of the start values (doc/formats.rst). Fields
    // that the channel does not use (LFSR lengths of a memory-code channel, the slot of an LFSR
    // channel) are not checked.
    cfg_legal  = (cmd_q.cfg.code_len >= CodeChipWidth'(2))
              && (cmd_q.cfg.epoch_periods != '0)
              && (cmd_q.shadow.code_rate <= CodeRateMax)
              && (32'(cmd_q.shadow.profile) < Cfg.num_profiles)
              && (32'(cmd_q.cfg.band) < Cfg.num_bands);
    range_legal = (cmd_q.start.code_chip < cmd_q.cfg.code_len)
               && (cmd_q.start.period_idx < cmd_q.cfg.epoch_periods)
               && (32'(cmd_q.cfg.sec_len) <= SecCodeMaxLen)
               && ((cmd_q.cfg.sec_len < 8'd2) || (8'(cmd_q.start.sec_idx) < cmd_q.cfg.sec_len));
    if (cmd_q.cfg.code_src == CodeSrcMemory) begin
      src_legal = (32'(cmd_q.cfg.mcode_slot) < Cfg.mcode_slots)
               && slot_loaded[cmd_q.cfg.mcode_slot]
               && (32'(cmd_q.cfg.code_len) <= McodeSlotChips);
    end else begin
      src_legal = (cmd_q.cfg.lfsr_a_len >= 4'd2) && (32'(cmd_q.cfg.lfsr_a_len) <= LfsrMaxStages)
               && (cmd_q.cfg.lfsr_b_len >= 4'd2) && (32'(cmd_q.cfg.lfsr_b_len) <= LfsrMaxStages);
    end
    cfg_legal = cfg_legal && range_legal && src_legal;
    shadow_legal = (cmd_q.shadow.code_rate <= CodeRateMax)
                && (32'(cmd_q.shadow.profile) < Cfg.num_profiles);
  end

  // ---------------------------------------------------------------------------------------------
  // Command state machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin : command_fsm
    state_d         = state_q;
    done_d          = 1'b0;
    refused_d       = 1'b0;
    rdback_load     = 1'b0;
    eff_start_o     = 1'b0;
    eff_stop_o      = 1'b0;
    eff_stop_pend_o = 1'b0;
    eff_cfg_error_o = 1'b0;
    rd_req_o        = 1'b0;
    case (state_q)
      CmdIdle: begin
        if (cmd_load) begin
          state_d = CmdCheck;
        end
      end
      CmdCheck: begin
        case (cmd_q.op)
          ChanCmdStart, ChanCmdHandover: begin
            if (hold) begin
              state_d = CmdCheck;
            end else if (!startable || pool_refused || drain_i) begin
              refused_d = 1'b1;
              state_d   = CmdIdle;
            end else if (!cfg_legal) begin
              eff_cfg_error_o = 1'b1;
              done_d          = 1'b1;
              state_d         = CmdIdle;
            end else begin
              state_d = CmdRam;
            end
          end
          ChanCmdStop: begin
            // A slot end being written back changes the channel's state: decide after it.
            if (!hold) begin
              if (cur_in_flight) begin
                eff_stop_pend_o = 1'b1;
                state_d         = CmdStopWait;
              end else begin
                eff_stop_o = 1'b1;
                done_d     = 1'b1;
                state_d    = CmdIdle;
              end
            end
          end
          ChanCmdShadow: begin
            if (!shadowable || !shadow_legal) begin
              refused_d = 1'b1;
              state_d   = CmdIdle;
            end else begin
              state_d = CmdRam;
            end
          end
          ChanCmdRead: begin
            rd_req_o = !hold;
            if (!hold && rd_gnt_i) begin
              state_d = CmdRam;
            end
          end
          default: begin
            refused_d = 1'b1;
            state_d   = CmdIdle;
          end
        endcase
      end
      CmdRam: begin
        if (ram_cmd_ready_i) begin
          if (cmd_q.op == ChanCmdRead) begin
            state_d = CmdReadback;
          end else if (is_start && runs_moved) begin
            refused_d = 1'b1;
            state_d   = CmdIdle;
          end else begin
            eff_start_o = is_start;
            done_d      = 1'b1;
            state_d     = CmdIdle;
          end
        end
      end
      CmdReadback: begin
        if (ram_rdback_valid_i) begin
          rdback_load = 1'b1;
          done_d      = 1'b1;
          state_d     = CmdIdle;
        end
      end
      CmdStopWait: begin
        // acg_sched clears in-flight and sets ChanIdle in the cycle the slot ends.
        if (!cur_in_flight) begin
          done_d  = 1'b1;
          state_d = CmdIdle;
        end
      end
      default: begin
        state_d = CmdIdle;
      end
    endcase
  end

  `ACG_FF(state_q, state_d, CmdIdle, clk_i, rst_ni)
  `ACG_FF(done_q, done_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(refused_q, refused_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(rdback_valid_q, rdback_load, 1'b0, clk_i, rst_ni)
  // The band's run count at the check of a START (any command: only a START reads it).
  `ACG_FFL(runs_q, band_runs_i[band_sel], state_q == CmdCheck, '0, clk_i, rst_ni)
  // The scheduler RAM words of a READ arrive the cycle after the read in the check.
  `ACG_FF(rd_latch_q, rd_req_o && rd_gnt_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(rb_next_idx_q, rd_next_idx_i, rd_latch_q, clk_i)
  `ACG_FFLNR(rb_late_q, rd_late_i, rd_latch_q, clk_i)

  // A decision must not meet a grant of the same channel in its cycle, and the slot ends the
  // check waits for must not be renewed by new slots: no grant while a command is in its check.
  assign block_grant_o     = (state_q == CmdCheck);
  assign eff_idx_o         = cmd_idx;
  assign eff_start_idx_o   = cmd_q.start.start_idx;
  assign eff_band_o        = cmd_q.cfg.band;
  assign eff_loop_closed_o = cmd_q.cfg.loop_closed;

  // ---------------------------------------------------------------------------------------------
  // Channel RAM command and readback
  // ---------------------------------------------------------------------------------------------
  always_comb begin : ram_command
    case (cmd_q.op)
      ChanCmdStart:    ram_op = ChanRamStart;
      ChanCmdHandover: ram_op = ChanRamStart;
      ChanCmdShadow:   ram_op = ChanRamShadow;
      default:         ram_op = ChanRamRead;
    endcase
    ram_cmd_valid_o  = (state_q == CmdRam);
    ram_cmd_o.op     = ram_op;
    ram_cmd_o.chan   = cmd_q.chan;
    ram_cmd_o.cfg    = cmd_q.cfg;
    ram_cmd_o.start  = cmd_q.start;
    ram_cmd_o.shadow = cmd_q.shadow;
  end

  always_comb begin : readback
    rdback_d.state      = cur_state;
    rdback_d.next_idx   = rb_next_idx_q;
    rdback_d.late_count = rb_late_q;
    rdback_d.ctx        = ram_rdback_i;
  end

  `ACG_FFLNR(rdback_q, rdback_d, rdback_load, clk_i)

  assign host_cmd_done_o    = done_q;
  assign host_cmd_refused_o = refused_q;
  assign readback_valid_o   = rdback_valid_q;
  assign readback_o         = rdback_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane, LaneIdx < Cfg.num_lanes)
  `ACG_ASSERT_INIT(check_local_channels, NumLocal >= 2)
  `ACG_ASSERT_INIT(check_mcode_slots, Cfg.mcode_slots <= McodeSlotsMax)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(host_valid_known, !$isunknown(host_cmd_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(ram_ready_known, !$isunknown(ram_cmd_ready_i), clk_i, rst_ni)
  `ACG_ASSERT(rdback_valid_known, !$isunknown(ram_rdback_valid_i), clk_i, rst_ni)
  `ACG_ASSUME(host_valid_held, host_cmd_valid_i && !host_cmd_ready_o |=> host_cmd_valid_i, clk_i,
              rst_ni)
  `ACG_ASSUME(host_data_stable, host_cmd_valid_i && !host_cmd_ready_o |=> $stable(host_cmd_i),
              clk_i, rst_ni)
  // Commands reach the lane that serves their channel.
  if (Cfg.num_lanes > 1) begin : gen_check_lane
    `ACG_ASSUME(host_cmd_lane,
                host_cmd_valid_i |-> (32'(host_cmd_i.chan) & (Cfg.num_lanes - 1)) == LaneIdx, clk_i,
                rst_ni)
  end
  `ACG_ASSERT(ram_valid_held, ram_cmd_valid_o && !ram_cmd_ready_i |=> ram_cmd_valid_o, clk_i,
              rst_ni)
  `ACG_ASSERT(ram_data_stable, ram_cmd_valid_o && !ram_cmd_ready_i |=> $stable(ram_cmd_o), clk_i,
              rst_ni)
  // The context summary answers only a ChanRamRead.
  `ACG_ASSUME(rdback_solicited, ram_rdback_valid_i |-> (state_q == CmdReadback), clk_i, rst_ni)
  // Exactly one answer per command: never both, and none while a command is still running.
  `ACG_ASSERT(one_answer, !(done_q && refused_q), clk_i, rst_ni)
  `ACG_ASSERT(answer_after_command, done_q || refused_q |-> $past(state_q != CmdIdle), clk_i,
              rst_ni)
  `ACG_ASSERT(readback_with_done, readback_valid_o |-> done_q, clk_i, rst_ni)
  `ACG_ASSERT(state_legal, state_q inside {CmdIdle, CmdCheck, CmdRam, CmdReadback, CmdStopWait},
              clk_i, rst_ni)
  `ACG_ASSERT(pool_known, !$isunknown(ho_pool_i), clk_i, rst_ni)
  // A handover reaches the channel RAM only for a channel that was in the pool at the check.
  `ACG_ASSERT(
    handover_pooled,
    (state_q == CmdCheck) && !refused_d && (cmd_q.op == ChanCmdHandover) |-> ho_pool_i[cmd_idx],
    clk_i, rst_ni)
  `ACG_COVER(cover_handover_pool_refused, (state_q == CmdCheck) && pool_refused && startable,
             clk_i, rst_ni)
  // The check decides in the first cycle nothing holds it: a READ's read is then granted, as
  // only a slot end's arrival, which holds the check, takes the port before it.
  `ACG_ASSERT(check_decides, (state_q == CmdCheck) && !hold |=> (state_q != CmdCheck), clk_i,
              rst_ni)
  // The check is bounded. No grant is loaded while it lasts, so only the M channels in flight
  // in its first cycle can bring a slot end, each holding the slot-end path 4 cycles (arrival,
  // S1 to S3); a START's word takes one more cycle; a START of a channel that stops during the
  // check waits at most 4 cycles for a key picked before the stop. It decides at the latest in
  // its cycle 4 M + 5, its first cycle being cycle 0.
  localparam int unsigned CheckCountWidth = $clog2(4 * NumLocal + 6) + 1;

  typedef logic [CheckCountWidth-1:0] check_count_t;

  check_count_t check_age_d;
  check_count_t check_age_q;  // cycles of the check before this one
  check_count_t check_limit_d;
  check_count_t check_limit_q;  // last cycle of the check, set in its first cycle
  check_count_t check_limit;

  always_comb begin : check_bound
    check_age_d   = (state_q == CmdCheck) ? check_age_q + 1'b1 : '0;
    check_limit_d = check_count_t'(4 * $countones(chan_in_flight_i) + 5);
    check_limit   = (check_age_q == '0) ? check_limit_d : check_limit_q;
  end

  `ACG_FF(check_age_q, check_age_d, '0, clk_i, rst_ni)
  `ACG_FFL(check_limit_q, check_limit_d, (state_q == CmdCheck) && (check_age_q == '0), '0, clk_i,
           rst_ni)

  `ACG_ASSERT(check_bounded, (state_q == CmdCheck) |-> (check_age_q <= check_limit), clk_i, rst_ni)
  `ACG_COVER(cover_check_held, (state_q == CmdCheck) && (check_age_q > check_count_t'(2)), clk_i,
             rst_ni)
`endif

endmodule
