// Grant check of one lane's scheduler: winner register, exact readiness check, grant register.
//
// Function: takes the selection's winner once its key is due and it still takes part, as a
// registered one-hot that masks it from the selection (W); reads its pointer and late RAM words
// (R); computes the groups written beyond its read index (A, the one 48-bit subtract of the
// lane); then grants it when they reach the groups it waits for, or requests a new key when
// they do not (G). A grant with the loop gate closed counts a late update in the late RAM.
// The grant register holds the grant until the lane takes it. One winner is checked at a time.
// Latency: W to G 3 cycles when the read port is free; the grant is offered the cycle after G;
// a new winner can be loaded in that cycle. The winner's flops change the cycle after G.
// Handshakes: rd_req_o / rd_gnt_i for the shared read port (the words arrive the next cycle);
// slot_grant valid/ready; slot_granted_o is a registered pulse per grant taken.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_grant #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type ptr_word_t = logic,  // pointer RAM word
  parameter type slot_grant_t = logic,  // scheduler -> lane
  parameter int unsigned LaneIdx = 0,  // lane served
  parameter int unsigned KeyWidth = 16,  // EDF key bits
  parameter int unsigned NeedLate = 3008,  // groups a closed gate waits for
  parameter int unsigned LateWidth = 32,  // late-update count bits
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumBands = Cfg.num_bands,
  localparam int unsigned LocalIdxWidth = $clog2(NumLocal)
) (
  input  logic                                     clk_i,               // core clock
  input  logic                                     rst_ni,              // core reset
  // Selection
  input  logic                                     win_valid_i,         // a winner
  input  logic                 [LocalIdxWidth-1:0] win_idx_i,           // its channel
  input  logic                 [     KeyWidth-1:0] win_key_i,           // its key
  input  logic                 [     KeyWidth-1:0] now_key_i,           // present time
  // Channels
  input  logic                 [     NumLocal-1:0] elig_i,              // takes part
  input  acg_pkg::chan_state_e [     NumLocal-1:0] state_i,             // run state
  input  logic                 [     NumLocal-1:0] gate_closed_i,       // loop gate
  input  logic                 [     NumLocal-1:0] late_valid_i,        // count valid
  input  logic                 [     NumLocal-1:0] band_i,              // band read
  input  acg_pkg::sample_idx_t [     NumBands-1:0] band_wr_idx_i,       // write index
  input  logic                                     block_grant_i,       // command check
  output logic                 [     NumLocal-1:0] check_hit_o,         // being checked
  output logic                 [     NumLocal-1:0] grant_hit_o,         // granted
  output logic                 [     NumLocal-1:0] late_hit_o,          // granted late
  output logic                 [     NumLocal-1:0] recheck_hit_o,       // not ready
  output logic                                     busy_o,              // checking
  // RAMs
  output logic                                     rd_req_o,            // read wanted
  output logic                 [LocalIdxWidth-1:0] rd_idx_o,            // its channel
  input  logic                                     rd_gnt_i,            // read now
  input  ptr_word_t                                ptr_data_i,          // next cycle
  input  logic                 [    LateWidth-1:0] late_data_i,         // next cycle
  output logic                                     late_wr_o,           // late count
  output logic                 [LocalIdxWidth-1:0] late_wr_idx_o,       // its channel
  output logic                 [    LateWidth-1:0] late_wr_data_o,      // new count
  // Lane
  output logic                                     slot_grant_valid_o,  // grant offered
  input  logic                                     slot_grant_ready_i,  // lane takes it
  output slot_grant_t                              slot_grant_o,        // the grant
  output logic                                     slot_granted_o       // pulse: taken
);

  import acg_pkg::*;

  localparam int unsigned LogL = $clog2(Cfg.lane_samples);
  localparam int unsigned LaneBits = $clog2(Cfg.num_lanes);
  localparam int unsigned ChanIdxWidth = $clog2(Cfg.num_channels);
  localparam int unsigned GroupsWidth = SlotGroupsWidth;
  localparam logic [GroupsWidth-1:0] GroupsSat = '1;

  typedef logic [LocalIdxWidth-1:0] local_idx_t;
  typedef logic [GroupsWidth-1:0] groups_t;
  typedef logic [KeyWidth-1:0] key_t;

  // Check phases of the winner.
  typedef enum logic [1:0] {
    ChkIdle   = 2'd0,  // no winner: load the next due one
    ChkRead   = 2'd1,  // winner registered: read its RAM words
    ChkAvail  = 2'd2,  // words arrive: groups written beyond its read index
    ChkDecide = 2'd3   // grant, re-key or release
  } chk_phase_e;

  chk_phase_e                  phase_d;
  chk_phase_e                  phase_q;
  local_idx_t                  win_idx_q;
  key_t                        due_diff;
  logic                        win_load;
  logic                        avail_load;
  sample_idx_t                 avail_from;
  sample_idx_t                 avail_diff;
  groups_t                     avail_groups;
  groups_t                     avail_q;
  logic                        behind_q;  // the read index lies beyond the write index
  groups_t                     need_q;
  sample_idx_t                 start_q;
  logic        [LateWidth-1:0] late_q;
  logic                        ready;
  logic                        grant_free;
  logic                        grant_load;
  logic                        recheck;
  logic                        grant_valid_q;
  slot_grant_t                 grant_d;
  slot_grant_t                 grant_q;
  logic                        granted_q;

  // ---------------------------------------------------------------------------------------------
  // W: the winner is due (its key not after now) and still takes part
  // ---------------------------------------------------------------------------------------------
  always_comb begin : winner_load
    due_diff = now_key_i - win_key_i;
    win_load = (phase_q == ChkIdle) && win_valid_i && !due_diff[KeyWidth-1] && elig_i[win_idx_i];
  end

  `ACG_FFLNR(win_idx_q, win_idx_i, win_load, clk_i)

  // ---------------------------------------------------------------------------------------------
  // A: groups written beyond the read index, saturated; the groups the winner waits for
  // ---------------------------------------------------------------------------------------------
  logic unused_ptr_data;

  // Of the RAM word only the read index and the need matter here.
  assign unused_ptr_data = ^{ptr_data_i.ep_acc, ptr_data_i.ep_len, ptr_data_i.bnd_seen,
                             ptr_data_i.len_known};
  // The count is taken from the RAM word, then again every cycle the decision waits (for the
  // grant register or a command check), so that a grant covers what is written when it loads.
  assign avail_load = (phase_q == ChkAvail) || (phase_q == ChkDecide);

  always_comb begin : avail
    avail_from = (phase_q == ChkAvail) ? ptr_data_i.next_idx : start_q;
    avail_diff = band_wr_idx_i[(NumBands>1)?band_i[win_idx_q] : 1'b0] - avail_from;
    if (|avail_diff[SampleIdxWidth-1:LogL+GroupsWidth]) begin
      avail_groups = GroupsSat;
    end else begin
      avail_groups = avail_diff[LogL+:GroupsWidth];
    end
  end

  `ACG_FFLNR(avail_q, avail_groups, avail_load, clk_i)
  `ACG_FFLNR(behind_q, avail_diff[SampleIdxWidth-1], avail_load, clk_i)
  `ACG_FFLNR(need_q, gate_closed_i[win_idx_q] ? groups_t'(NeedLate) : ptr_data_i.need,
             phase_q == ChkAvail, clk_i)
  `ACG_FFLNR(start_q, ptr_data_i.next_idx, phase_q == ChkAvail, clk_i)
  `ACG_FFLNR(late_q, late_data_i, phase_q == ChkAvail, clk_i)

  // ---------------------------------------------------------------------------------------------
  // G: grant, re-key or release
  // ---------------------------------------------------------------------------------------------
  always_comb begin : decide
    ready      = !behind_q && (avail_q >= need_q);
    grant_free = !grant_valid_q || slot_grant_ready_i;
    grant_load = 1'b0;
    recheck    = 1'b0;
    phase_d    = phase_q;
    case (phase_q)
      ChkIdle: begin
        if (win_load) begin
          phase_d = ChkRead;
        end
      end
      ChkRead: begin
        if (rd_gnt_i) begin
          phase_d = ChkAvail;
        end
      end
      ChkAvail: begin
        phase_d = ChkDecide;
      end
      ChkDecide: begin
        // A channel stopped, drained or re-keyed meanwhile is released as it stands.
        if (!elig_i[win_idx_q]) begin
          phase_d = ChkIdle;
        end else if (!ready) begin
          recheck = 1'b1;
          phase_d = ChkIdle;
        end else if (grant_free && !block_grant_i) begin
          grant_load = 1'b1;
          phase_d    = ChkIdle;
        end
      end
      default: begin
        phase_d = ChkIdle;
      end
    endcase
  end

  `ACG_FF(phase_q, phase_d, ChkIdle, clk_i, rst_ni)

  always_comb begin : hits
    check_hit_o              = '0;
    grant_hit_o              = '0;
    late_hit_o               = '0;
    recheck_hit_o            = '0;
    check_hit_o[win_idx_q]   = (phase_q != ChkIdle);
    grant_hit_o[win_idx_q]   = grant_load;
    late_hit_o[win_idx_q]    = grant_load && gate_closed_i[win_idx_q];
    recheck_hit_o[win_idx_q] = recheck;
  end

  assign busy_o   = (phase_q != ChkIdle);
  assign rd_req_o = (phase_q == ChkRead);
  assign rd_idx_o = win_idx_q;

  // A late grant counts one late update (from 0 when the count is not valid since START).
  always_comb begin : late_count
    late_wr_o      = grant_load && gate_closed_i[win_idx_q];
    late_wr_idx_o  = win_idx_q;
    late_wr_data_o = 1;
    if (late_valid_i[win_idx_q]) begin
      late_wr_data_o = (&late_q) ? late_q : late_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Grant register
  // ---------------------------------------------------------------------------------------------
  always_comb begin : grant_word
    grant_d.chan       = (ChanIdxWidth'(win_idx_q) << LaneBits) | ChanIdxWidth'(LaneIdx);
    grant_d.first      = (state_i[win_idx_q] == ChanStarting);
    grant_d.start_idx  = start_q;
    grant_d.max_groups = (avail_q > groups_t'(SlotGroupsMax)) ? groups_t'(SlotGroupsMax) : avail_q;
  end

  `ACG_FF(grant_valid_q, grant_load || (grant_valid_q && !slot_grant_ready_i), 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(grant_q, grant_d, grant_load, clk_i)
  `ACG_FF(granted_q, grant_valid_q && slot_grant_ready_i, 1'b0, clk_i, rst_ni)

  assign slot_grant_valid_o = grant_valid_q;
  assign slot_grant_o       = grant_q;
  assign slot_granted_o     = granted_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lane, LaneIdx < Cfg.num_lanes)
  `ACG_ASSERT_INIT(check_need_late, (NeedLate >= SlotGroupsMin) && (NeedLate < (1 << GroupsWidth)))
  `ACG_ASSERT_INIT(check_grant_width, $bits(slot_grant_t)
                   == ChanIdxWidth + 1 + SampleIdxWidth + SlotGroupsWidth)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  logic grant_groups_ok;

  assign grant_groups_ok = (slot_grant_o.max_groups >= GroupsWidth'(SlotGroupsMin))
                        && (slot_grant_o.max_groups <= GroupsWidth'(SlotGroupsMax));

  `ACG_ASSERT(grant_ready_known, !$isunknown(slot_grant_ready_i), clk_i, rst_ni)
  `ACG_ASSERT(grant_valid_held, slot_grant_valid_o && !slot_grant_ready_i |=> slot_grant_valid_o,
              clk_i, rst_ni)
  `ACG_ASSERT(grant_data_stable,
              slot_grant_valid_o && !slot_grant_ready_i |=> $stable(slot_grant_o), clk_i, rst_ni)
  `ACG_ASSERT(grant_groups_range, slot_grant_valid_o |-> grant_groups_ok, clk_i, rst_ni)
  // The grant covers the groups the channel waited for.
  `ACG_ASSERT(grant_covers_need, grant_load |-> (avail_q >= need_q), clk_i, rst_ni)
  `ACG_ASSERT(check_onehot, $onehot0(check_hit_o), clk_i, rst_ni)
  // The winner took part in the selection when it was loaded, and was due.
  `ACG_ASSERT(winner_took_part, win_load |-> elig_i[win_idx_i] && !due_diff[KeyWidth-1], clk_i,
              rst_ni)
  `ACG_COVER(cover_grant_queued, slot_grant_valid_o && !slot_grant_ready_i, clk_i, rst_ni)
  `ACG_COVER(cover_recheck, recheck, clk_i, rst_ni)
  `ACG_COVER(cover_late_grant, late_wr_o, clk_i, rst_ni)
  // A check held by the command engine is released within a bound. A command check lasts at
  // most 4 cycles per channel in flight plus 6 (acg_sched_cmd), so the decision waits for
  // block_grant_i at most 4 NumLocal + 6 cycles in a row. The read waits only for slot ends'
  // arrivals (no grant is loaded during the check, so at most one per channel in flight) and
  // for a READ's read (one per command, at least four cycles apart): at most 2 NumLocal + 2.
  localparam int unsigned BlockMax = 4 * NumLocal + 6;
  localparam int unsigned ReadWaitMax = 2 * NumLocal + 2;
  localparam int unsigned WaitCountWidth = $clog2(BlockMax) + 1;

  typedef logic [WaitCountWidth-1:0] wait_count_t;

  wait_count_t block_wait_q;  // cycles in a row the decision waited for a command check
  wait_count_t read_wait_q;  // cycles the read has waited for the port

  `ACG_FF(block_wait_q, ((phase_q == ChkDecide) && block_grant_i) ? block_wait_q + 1'b1 : '0, '0,
          clk_i, rst_ni)
  `ACG_FF(read_wait_q, ((phase_q == ChkRead) && !rd_gnt_i) ? read_wait_q + 1'b1 : '0, '0, clk_i,
          rst_ni)

  `ACG_ASSERT(decide_block_bounded, block_wait_q <= wait_count_t'(BlockMax), clk_i, rst_ni)
  `ACG_ASSERT(read_wait_bounded, read_wait_q <= wait_count_t'(ReadWaitMax), clk_i, rst_ni)
  `ACG_COVER(cover_decide_blocked,
             (phase_q == ChkDecide) && block_grant_i && ready && elig_i[win_idx_q], clk_i, rst_ni)
`endif

endmodule
