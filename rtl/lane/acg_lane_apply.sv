// Slot preparation of a lane: the shadows applied at an epoch start, in the timing contract's
// order (a host commit; else nothing at the boundary right after a commit; else the loop update
// for the epoch being opened; else the late mark of a loop-closed channel), the code rate held
// to the specification's maximum, the configuration check and the finger functions of the
// profile in force, from the entries a slot load read from the channel state RAM.
// Latency: combinational (acg_lane_slot registers the outputs). Handshakes: none.
`include "acg/assertions.svh"

module acg_lane_apply #(
  parameter  acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned       NB  = Cfg.num_bands,
  localparam int unsigned       NR  = Cfg.num_profiles,
  localparam int unsigned       NF  = Cfg.num_fingers
) (
  // Finger-profile table
  input acg_pkg::finger_func_t [NR-1:0][NF-1:0] profiles_i,  // profiles
  // Entries of the slot load
  // Waiver: the check reads only some fields of the configuration; acg_lane_slot registers it
  // whole for the code generator.
  // verilator lint_off UNUSEDSIGNAL
  input acg_pkg::chan_cfg_t ld_cfg_i,  // configuration
  // verilator lint_on UNUSEDSIGNAL
  input acg_lane_pkg::lane_ctx_t ld_ctx_i,  // context
  input acg_pkg::chan_shadow_t ld_host_i,  // host shadow
  input logic ld_host_pending_i,  // applies now
  input logic ld_host_prev_i,  // a host shadow applied at the previous boundary
  input acg_lane_pkg::loop_shadow_t ld_loop_i,  // loop shadow
  input logic ld_loop_valid_i,  // written
  input logic ld_epoch_open_i,  // epoch start
  // Prepared slot
  output acg_lane_pkg::lane_ctx_t ctx_o,  // context with the shadows applied
  output logic error_o,  // configuration refused
  output acg_pkg::finger_func_t [NF-1:0] fingers_o  // finger functions in force
);

  localparam int unsigned LfsrMinStages = 2;  // shortest LFSR register
  localparam int unsigned CodeLenMin = 2;  // shortest code
  localparam int unsigned SecLenMin = 2;  // shortest secondary code; 0 and 1 mean none
  localparam int unsigned SecLenWidth = acg_pkg::SecIdxWidth + 1;

  // Shadows at an epoch start, in the contract's order: a host commit overrides a loop update
  // for the same boundary; the boundary after a commit applies no loop update (it was computed
  // from the epoch before the commit) and is not late; a loop-closed channel without its update
  // is marked late. Stale or late loop updates never match the epoch being opened.
  always_comb begin : apply_shadows
    ctx_o = ld_ctx_i;
    if (ld_epoch_open_i) begin
      if (ld_host_pending_i) begin
        ctx_o.code_rate         = ld_host_i.code_rate;
        ctx_o.carr_rate         = ld_host_i.carr_rate;
        ctx_o.profile           = ld_host_i.profile;
        ctx_o.tap_spacing       = ld_host_i.tap_spacing;
        ctx_o.flags.shadow_host = 1'b1;
      end else if (ld_host_prev_i) begin
        ctx_o.flags.shadow_loop = 1'b0;
      end else if (ld_loop_valid_i && (ld_loop_i.target_epoch
                                        == ld_ctx_i.epoch_idx[acg_lane_pkg::LoopTargetWidth-1:0]))
      begin
        ctx_o.code_rate         = ld_loop_i.code_rate;
        ctx_o.carr_rate         = ld_loop_i.carr_rate;
        ctx_o.flags.shadow_loop = 1'b1;
      end else if (ld_cfg_i.loop_closed && (ld_ctx_i.epoch_idx >= 2)) begin
        ctx_o.flags.late_update = 1'b1;
      end
    end
    // The chip window of the code generator holds rates up to the specification's maximum.
    if (ctx_o.code_rate > acg_pkg::CodeRateMax) begin
      ctx_o.code_rate = acg_pkg::CodeRateMax;
    end
  end

  // Configurations the lane cannot run: the specification's list, the code generator's chip
  // window, and start values outside their ranges.
  always_comb begin : check_config
    logic lfsr_bad;
    logic mcode_bad;
    lfsr_bad  = (32'(ld_cfg_i.lfsr_a_len) < LfsrMinStages)
             || (32'(ld_cfg_i.lfsr_a_len) > acg_pkg::LfsrMaxStages)
             || (32'(ld_cfg_i.lfsr_b_len) < LfsrMinStages)
             || (32'(ld_cfg_i.lfsr_b_len) > acg_pkg::LfsrMaxStages);
    mcode_bad = (32'(ld_cfg_i.mcode_slot) >= Cfg.mcode_slots)
             || (32'(ld_cfg_i.code_len) > acg_pkg::McodeSlotChips);
    error_o = (32'(ld_cfg_i.code_len) < CodeLenMin)
                 || (ld_cfg_i.epoch_periods == '0)
                 || ((ld_cfg_i.code_src == acg_pkg::CodeSrcLfsr) ? lfsr_bad : mcode_bad)
                 || (32'(ld_cfg_i.band) >= NB)
                 || (32'(ctx_o.profile) >= NR)
                 || (32'(ld_cfg_i.sec_len) > acg_pkg::SecCodeMaxLen)
                 || (ld_ctx_i.code.chip >= ld_cfg_i.code_len)
                 || (ld_ctx_i.code.period_idx >= ld_cfg_i.epoch_periods)
                 || ((32'(ld_cfg_i.sec_len) >= SecLenMin)
                     && (SecLenWidth'(ld_ctx_i.code.sec_idx) >= ld_cfg_i.sec_len));
    fingers_o = '0;
    for (int unsigned r = 0; r < NR; r++) begin
      if (32'(ctx_o.profile) == r) begin
        fingers_o = profiles_i[r];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))

endmodule
