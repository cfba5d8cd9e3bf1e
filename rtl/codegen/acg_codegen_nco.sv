// Code NCO and chip state of the code generator: stage F of the lane pipeline.
//
// Per step (one lane group of L samples) it forms the phase frac + k*R of every sample from the
// prepared multiples k*R, the chip offset of every sample from the group's first chip, the
// period ends (several for a code shorter than CodeLenMin) and the epoch boundary (cut) with
// the number of samples before it, the next code state (an LFSR jump of up to ChipAdvMax
// steps, reloads at period ends and at the register-A short cycle), the LFSR chips of every
// chip offset, the BOC sign and the period-end count of every sample and the secondary-code
// chips after each period end (their code bits are looked up in stage C1). The memory-code
// word pair of the group's first chip is read here.
// step_first_i takes the state and constants of the prepared slot (nx_*) for this group and
// keeps the constants for the slot's following groups. step_null_i passes a masked group and
// leaves the state (after step_first_i: the prepared state).
// Latency: step_cut_o is combinational; the f_* outputs and state_o are registered (1 cycle).
// Handshakes: none; a step is taken in every cycle step_valid_i is high.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_codegen_nco #(
  parameter  acg_pkg::acg_cfg_t Cfg        = acg_pkg::AcgCfgDefault,
  localparam int unsigned       L          = Cfg.lane_samples,
  localparam int unsigned       AdvMax     = acg_codegen_pkg::chip_adv_max(L),
  localparam int unsigned       Span       = acg_codegen_pkg::chip_span(L),
  localparam int unsigned       OffWidth   = $clog2(AdvMax + 1),
  localparam int unsigned       EndWidth   = $clog2(AdvMax + 2),
  localparam int unsigned       CutWidth   = $clog2(L + 1),
  localparam int unsigned       PhaseWidth = acg_pkg::CodeFracWidth + OffWidth,
  localparam int unsigned       HeadChips  = Span - 1,
  localparam int unsigned       Ends       = acg_codegen_pkg::period_ends(L),
  localparam int unsigned       NendWidth  = $clog2(Ends + 1),
  localparam int unsigned       SecWidth   = acg_pkg::SecIdxWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // async reset
  // Prepared slot
  input acg_codegen_pkg::code_nco_t nx_state_i,  // first state
  input acg_codegen_pkg::code_slot_t nx_slot_i,  // constants
  input logic [L-1:0][PhaseWidth-1:0] nx_mult_i,  // (k+1)*R
  input acg_codegen_pkg::lfsr_t [AdvMax-1:0] nx_init_a_i,  // A after m steps
  input acg_codegen_pkg::lfsr_t [AdvMax-1:0] nx_init_b_i,  // B after m steps
  input logic [HeadChips-1:0] nx_head_i,  // memory head
  // Step
  input logic step_valid_i,  // group enters
  input logic step_first_i,  // first of slot
  input logic step_null_i,  // not processed
  output logic step_cut_o,  // epoch boundary
  output logic [CutWidth-1:0] step_cut_samples_o,  // before it
  output acg_codegen_pkg::code_nco_t state_o,  // after step
  // Memory-code read of the group's word pair
  output logic mc_rd_req_o,  // read
  output logic [acg_codegen_pkg::McodeSlotFieldWidth-1:0] mc_rd_slot_o,  // slot
  output logic [acg_codegen_pkg::McodeWordIdxWidth-1:0] mc_rd_word_o,  // first word
  // Stage F outputs (registered)
  output logic f_valid_o,  // group valid
  output logic f_first_o,  // first of slot
  output logic [L-1:0] f_mask_o,  // samples used
  output logic [L-1:0][OffWidth-1:0] f_off_o,  // chip offsets
  output logic [L-1:0] f_boc_o,  // BOC signs
  output logic [L-1:0][NendWidth-1:0] f_nend_o,  // period ends before
  output logic [Ends:0][SecWidth-1:0] f_sec_seq_o,  // sec chip after m
  // Secondary code of the running slot (for stage C1)
  output logic slot_sec_on_o,  // present
  output logic [acg_pkg::SecCodeMaxLen-1:0] slot_sec_code_o,  // chips
  output logic [Span-1:0] f_lchip_o,  // LFSR chips
  output logic [Span-1:0] f_use_head_o,  // after period
  output logic [Span-1:0] f_head_o,  // head chips
  output acg_pkg::code_src_e f_src_o,  // code source
  output logic [5:0] f_chip_lo_o  // chip[5:0]
);

  localparam int unsigned ChipWidth = acg_pkg::CodeChipWidth;
  localparam int unsigned FracWidth = acg_pkg::CodeFracWidth;
  localparam logic [EndWidth-1:0] EndNone = EndWidth'(AdvMax + 1);

  typedef logic [PhaseWidth-1:0] phase_t;
  typedef acg_codegen_pkg::lfsr_t lfsr_t;
  typedef logic [ChipWidth-1:0] chip_t;
  typedef logic [OffWidth-1:0] off_t;
  typedef logic [EndWidth-1:0] end_t;
  typedef logic [EndWidth:0] end_sum_t;
  typedef logic [acg_pkg::SecIdxWidth-1:0] sec_idx_t;
  typedef logic [acg_pkg::EpochPeriodsWidth:0] period_sum_t;

  // Live state and the constants of the running slot.
  acg_codegen_pkg::code_nco_t                                 live_d;
  acg_codegen_pkg::code_nco_t                                 live_q;
  acg_codegen_pkg::code_slot_t                                slot_q;
  phase_t                      [        L-1:0]                mult_q;
  lfsr_t                       [   AdvMax-1:0]                init_a_q;
  lfsr_t                       [   AdvMax-1:0]                init_b_q;
  logic                        [HeadChips-1:0]                head_q;
  logic                                                       live_load;
  logic                                                       cut_pending_d;
  logic                                                       cut_pending_q;

  // Selected inputs of this step.
  acg_codegen_pkg::code_nco_t                                 cur_state;
  // Waiver: the secondary-code chips of the selected slot are not read here; stage C1 reads
  // them from slot_q, which holds the same slot in that cycle.
  // verilator lint_off UNUSEDSIGNAL
  acg_codegen_pkg::code_slot_t                                cur_set;
  // verilator lint_on UNUSEDSIGNAL
  phase_t                      [        L-1:0]                mult;
  lfsr_t                       [   AdvMax-1:0]                init_a;
  lfsr_t                       [   AdvMax-1:0]                init_b;
  logic                        [HeadChips-1:0]                head;

  // Period position: up to Ends period starts within a group (codes shorter than CodeLenMin).
  chip_t                                                      rem;
  chip_t                                                      rem_a;
  end_t                        [     Ends-1:0]                period_start;
  end_t                                                       reload_a_at;
  logic                        [     Ends-1:0]                last_at;
  sec_idx_t                    [       Ends:0]                sec_seq;

  // Phases of the group's samples and of the next group's first sample.
  phase_t                      [          L:0]                phase;
  off_t                        [          L:0]                off;
  logic                        [        L-1:0][     Ends-1:0] after_m;
  logic                        [     Ends-1:0]                pend_m;
  logic                        [        L-1:0]                after_cut;
  logic                        [        L-1:0]                boc;
  off_t                                                       adv;
  logic                                                       pend;
  logic                                                       cut;
  logic                        [ CutWidth-1:0]                cut_samples;
  logic                        [          L:0]                cut_onehot;
  logic                        [FracWidth-1:0]                cut_frac;
  logic                        [        L-1:0]                mask;

  // LFSR jump and chips.
  lfsr_t                       [     AdvMax:0]                jump_a;
  lfsr_t                       [     AdvMax:0]                jump_b;
  logic                        [     Span-1:0]                lchip;
  logic                        [     AdvMax:1]                a_restart_at;
  logic                        [     AdvMax:1]                b_restart_at;
  logic                        [     Span-1:0]                use_head;
  logic                        [     Span-1:0]                head_chip_sel;
  acg_codegen_pkg::code_nco_t                                 nxt;

  // Stage F registers.
  logic                        [        L-1:0][NendWidth-1:0] nend;
  logic                                                       f_valid_d;
  logic                                                       f_first_d;

  // ---------------------------------------------------------------------------------------------
  // Inputs of this step: the prepared slot on its first group, else the running slot.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : select_inputs
    cur_state = step_first_i ? nx_state_i : live_q;
    cur_set   = step_first_i ? nx_slot_i : slot_q;
    mult      = step_first_i ? nx_mult_i : mult_q;
    init_a    = step_first_i ? nx_init_a_i : init_a_q;
    init_b    = step_first_i ? nx_init_b_i : init_b_q;
    head      = step_first_i ? nx_head_i : head_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Period position: chip offsets of the chip 0 of the periods that start within the group
  // (period_start[0] the next one; later ones only for a code shorter than CodeLenMin, every
  // short_len offsets) and of the next register-A reload (reload_a_at), EndNone when beyond the
  // group; last_at[m]: the m-th period end completes the epoch. All from the registered state, in
  // parallel with the phase adds (a 14-bit subtract, then 3-bit adds of the prepared
  // multiples m * short_len, all in parallel).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : period_position
    end_sum_t next_start;
    rem             = cur_set.last_chip - cur_state.chip;
    rem_a           = cur_set.a_short - cur_state.lfsr_a_count - chip_t'(1);
    period_start[0] = (rem < chip_t'(AdvMax)) ? end_t'(rem) + end_t'(1) : EndNone;
    for (int unsigned m = 1; m < Ends; m++) begin
      next_start = end_sum_t'(period_start[0]) + end_sum_t'(cur_set.short_mult[m]);
      period_start[m] = EndNone;
      if ((cur_set.short_len != '0) && (next_start <= end_sum_t'(AdvMax))) begin
        period_start[m] = end_t'(next_start);
      end
    end
    reload_a_at = EndNone;
    if ((cur_set.a_short != '0) && (rem_a < chip_t'(AdvMax))) begin
      reload_a_at = end_t'(rem_a) + end_t'(1);
    end
    for (int unsigned m = 0; m < Ends; m++) begin
      last_at[m] = (period_sum_t'(cur_state.period_idx) + period_sum_t'(m))
                == period_sum_t'(cur_set.last_period);
    end
  end

  // Secondary-code chip after m period ends (m = 0: the current one). The code bit itself is
  // looked up in stage C1, off this chain of increments.
  always_comb begin : secondary_code
    sec_seq[0] = cur_state.sec_idx;
    for (int unsigned m = 1; m <= Ends; m++) begin
      sec_seq[m] = '0;
      if (cur_set.sec_on && (sec_seq[m-1] != cur_set.sec_last)) begin
        sec_seq[m] = sec_seq[m-1] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sample phases: one add per sample from the prepared multiples; the integer part is the chip
  // offset from the group's first chip. Critical path: this add, the compare with period_start,
  // the cut decision and the next-state multiplexers.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : sample_phases
    phase[0] = phase_t'(cur_state.frac);
    for (int unsigned k = 1; k <= L; k++) begin
      phase[k] = phase_t'(cur_state.frac) + mult[k-1];
    end
    for (int unsigned k = 0; k <= L; k++) begin
      off[k] = phase[k][PhaseWidth-1:FracWidth];
    end
    for (int unsigned k = 0; k < L; k++) begin
      for (int unsigned m = 0; m < Ends; m++) begin
        after_m[k][m] = (end_t'(off[k]) >= period_start[m]);
      end
      boc[k] = cur_set.boc_en && phase[k][FracWidth-1];
    end
    adv = off[L];
    for (int unsigned m = 0; m < Ends; m++) begin
      pend_m[m] = (end_t'(adv) >= period_start[m]);
    end
    pend = pend_m[0];
  end

  always_comb begin : cut_decision
    // The epoch boundary is the period end m that completes the epoch (at most one last_at).
    cut = !step_null_i && |(pend_m & last_at);
    for (int unsigned k = 0; k < L; k++) begin
      after_cut[k] = |(after_m[k] & last_at);
    end
    // after_cut[] is a thermometer code (the offsets never decrease within a group), so the
    // first sample from the boundary on is a one-hot select, two gate levels after the
    // compares; cut_samples and the boundary fraction are OR-ed from it (no adder).
    cut_onehot    = '0;
    cut_onehot[0] = after_cut[0];
    for (int unsigned k = 1; k < L; k++) begin
      cut_onehot[k] = after_cut[k] && !after_cut[k-1];
    end
    cut_onehot[L] = !after_cut[L-1];
    cut_samples   = '0;
    cut_frac      = '0;
    for (int unsigned k = 0; k <= L; k++) begin
      if (cut_onehot[k]) begin
        cut_samples = cut_samples | CutWidth'(k);
        cut_frac    = cut_frac | phase[k][FracWidth-1:0];
      end
    end
    mask = '1;
    if (step_null_i) begin
      mask = '0;
    end else if (cut) begin
      mask = ~after_cut;
    end
    step_cut_o         = step_valid_i && cut;
    step_cut_samples_o = cut_samples;
  end

  // ---------------------------------------------------------------------------------------------
  // LFSR jump: the registers after 0..AdvMax steps from the group's first chip.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : lfsr_jump
    lfsr_t a;
    lfsr_t b;
    a = cur_state.lfsr_a;
    b = cur_state.lfsr_b;
    for (int unsigned m = 0; m <= AdvMax; m++) begin
      jump_a[m] = a;
      jump_b[m] = b;
      a         = acg_codegen_pkg::lfsr_step(a, cur_set.lfsr_a.taps, cur_set.lfsr_a.mask);
      b         = acg_codegen_pkg::lfsr_step(b, cur_set.lfsr_b.taps, cur_set.lfsr_b.mask);
    end
  end

  // Restart points at the chip offsets 1..AdvMax of the group: both registers restart at a
  // period start (b_restart_at); register A also restarts every a_short chips counted from the
  // period start (a_restart_at): in the current period from its next reload reload_a_at on, in a
  // later period from its start. Only a reload interval below CodeLenMin (a_short_small) can fall
  // more than once within a group. All from registered values, in parallel with the phase adds.
  always_comb begin : restart_points
    logic [EndWidth:0] offset_gap;
    logic              in_period;
    logic              multiple;
    a_restart_at = '0;
    b_restart_at = '0;
    for (int unsigned o = 1; o <= AdvMax; o++) begin
      for (int unsigned e = 0; e < Ends; e++) begin
        b_restart_at[o] = b_restart_at[o] || (32'(period_start[e]) == o);
      end
      // Reloads of the current period (before its end).
      offset_gap = (EndWidth + 1)'(o) - (EndWidth + 1)'(reload_a_at);
      multiple   = (32'(reload_a_at) == o);
      for (int unsigned m = 1; m < AdvMax; m++) begin
        multiple = multiple || ((cur_set.a_short_small != '0) && (32'(reload_a_at) < o)
                              && (32'(offset_gap) == 32'(cur_set.a_mult[m])));
      end
      a_restart_at[o] = b_restart_at[o] || ((32'(period_start[0]) > o) && multiple);
      // Reloads of the periods that start within the group.
      for (int unsigned e = 0; e < Ends; e++) begin
        in_period  = (32'(period_start[e]) < o)
                  && ((e + 1 == Ends) || (32'(period_start[(e+1)%Ends]) > o));
        offset_gap = (EndWidth + 1)'(o) - (EndWidth + 1)'(period_start[e]);
        for (int unsigned m = 1; m < AdvMax; m++) begin
          if (in_period && (cur_set.a_short_small != '0)
              && (32'(offset_gap) == 32'(cur_set.a_mult[m]))) begin
            a_restart_at[o] = 1'b1;
          end
        end
      end
    end
  end

  // Chip at every offset j of the group: from the latest restart point at or before j (the
  // loop runs from the earliest to the latest, so the latest wins) the register runs from its
  // initial state, j - o chips in; without one it is the jump of j steps.
  always_comb begin : offset_chips
    logic a_bit;
    logic b_bit;
    for (int unsigned j = 0; j < Span; j++) begin
      a_bit            = acg_codegen_pkg::lfsr_out(jump_a[j], cur_set.lfsr_a.outsel);
      b_bit            = acg_codegen_pkg::lfsr_out(jump_b[j], cur_set.lfsr_b.outsel);
      use_head[j]      = 1'b0;
      head_chip_sel[j] = 1'b0;
      for (int unsigned o = 1; o <= j; o++) begin
        if (a_restart_at[o]) begin
          a_bit = acg_codegen_pkg::lfsr_out(init_a[j-o], cur_set.lfsr_a.outsel);
        end
        if (b_restart_at[o]) begin
          b_bit            = acg_codegen_pkg::lfsr_out(init_b[j-o], cur_set.lfsr_b.outsel);
          use_head[j]      = 1'b1;
          head_chip_sel[j] = head[j-o];
        end
      end
      lchip[j] = a_bit ^ b_bit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state after the group (the boundary sample's state after a cut).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : next_state
    end_t                                      last_start;
    logic     [acg_pkg::EpochPeriodsWidth-1:0] ends;
    sec_idx_t                                  sec_after;
    nxt        = cur_state;
    // The latest period start at or before the next group's first sample.
    last_start = period_start[0];
    ends       = 8'd1;
    sec_after  = sec_seq[1];
    for (int unsigned m = 1; m < Ends; m++) begin
      if (pend_m[m]) begin
        last_start = period_start[m];
        ends       = 8'(m + 1);
        sec_after  = sec_seq[m+1];
      end
    end
    if (cut) begin
      nxt.chip         = '0;
      nxt.frac         = cut_frac;
      nxt.lfsr_a       = init_a[0];
      nxt.lfsr_b       = init_b[0];
      nxt.lfsr_a_count = '0;
      nxt.sec_idx      = sec_seq[1];
      for (int unsigned m = 1; m < Ends; m++) begin
        if (last_at[m]) begin
          nxt.sec_idx = sec_seq[m+1];
        end
      end
      nxt.period_idx = '0;
    end else begin
      // The registers at the next group's first chip (offset adv): from the latest restart
      // point at or before it, else the jump of adv steps.
      nxt.frac         = phase[L][FracWidth-1:0];
      nxt.chip         = cur_state.chip + chip_t'(adv);
      nxt.lfsr_a       = jump_a[adv];
      nxt.lfsr_b       = jump_b[adv];
      nxt.lfsr_a_count = cur_state.lfsr_a_count + chip_t'(adv);
      for (int unsigned o = 1; o <= AdvMax; o++) begin
        for (int unsigned m = 0; o + m <= AdvMax; m++) begin
          if (32'(adv) == o + m) begin
            if (a_restart_at[o]) begin
              nxt.lfsr_a       = init_a[m];
              nxt.lfsr_a_count = chip_t'(m);
            end
            if (b_restart_at[o]) begin
              nxt.lfsr_b = init_b[m];
            end
          end
        end
      end
      if (pend) begin
        nxt.chip       = chip_t'(adv) - chip_t'(last_start);
        nxt.sec_idx    = sec_after;
        nxt.period_idx = cur_state.period_idx + ends;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Live state: a processed group advances it, a null group keeps the selected state.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : live_update
    live_load     = step_valid_i;
    live_d        = step_null_i ? cur_state : nxt;
    cut_pending_d = cut_pending_q;
    if (step_valid_i) begin
      cut_pending_d = cut;
    end
  end

  `ACG_FFLNR(live_q, live_d, live_load, clk_i)
  `ACG_FFLNR(slot_q, nx_slot_i, step_valid_i && step_first_i, clk_i)
  `ACG_FFLNR(mult_q, nx_mult_i, step_valid_i && step_first_i, clk_i)
  `ACG_FFLNR(init_a_q, nx_init_a_i, step_valid_i && step_first_i, clk_i)
  `ACG_FFLNR(init_b_q, nx_init_b_i, step_valid_i && step_first_i, clk_i)
  `ACG_FFLNR(head_q, nx_head_i, step_valid_i && step_first_i, clk_i)
  `ACG_FF(cut_pending_q, cut_pending_d, 1'b0, clk_i, rst_ni)

  assign state_o = live_q;

  // ---------------------------------------------------------------------------------------------
  // Memory-code read: the word pair of the group's first chip, in the step cycle.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : mcode_read
    mc_rd_req_o  = step_valid_i && !step_null_i && (cur_set.code_src == acg_pkg::CodeSrcMemory);
    mc_rd_slot_o = cur_set.mcode_slot;
    mc_rd_word_o = cur_state.chip[5+:acg_codegen_pkg::McodeWordIdxWidth];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage F registers.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : stage_outputs
    // Period ends before each sample (after_m[k] is a thermometer code).
    for (int unsigned k = 0; k < L; k++) begin
      nend[k] = '0;
      for (int unsigned m = 0; m < Ends; m++) begin
        if (after_m[k][m]) begin
          nend[k] = NendWidth'(m + 1);
        end
      end
    end
    f_valid_d = step_valid_i;
    f_first_d = step_valid_i && step_first_i;
  end

  `ACG_FF(f_valid_o, f_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(f_first_o, f_first_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(f_mask_o, mask, step_valid_i, clk_i)
  `ACG_FFLNR(f_off_o, off[L-1:0], step_valid_i, clk_i)
  `ACG_FFLNR(f_boc_o, boc, step_valid_i, clk_i)
  `ACG_FFLNR(f_nend_o, nend, step_valid_i, clk_i)
  `ACG_FFLNR(f_sec_seq_o, sec_seq, step_valid_i, clk_i)

  // The slot constants hold the running slot's values while its groups are in stage C1: a new
  // slot's constants are loaded at the end of its first group's F cycle.
  assign slot_sec_on_o   = slot_q.sec_on;
  assign slot_sec_code_o = slot_q.sec_code;
  `ACG_FFLNR(f_lchip_o, lchip, step_valid_i, clk_i)
  `ACG_FFLNR(f_use_head_o, use_head, step_valid_i, clk_i)
  `ACG_FFLNR(f_head_o, head_chip_sel, step_valid_i, clk_i)
  `ACG_FFLNR(f_src_o, cur_set.code_src, step_valid_i, clk_i)
  `ACG_FFLNR(f_chip_lo_o, cur_state.chip[5:0], step_valid_i, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_window, (Span <= AdvMax + 1) && (AdvMax < acg_codegen_pkg::CodeLenMin))
  `ACG_ASSERT_INIT(check_offsets, (1 << OffWidth) > AdvMax)
  `ACG_ASSERT_INIT(check_ends, (Ends >= 2) && (Ends <= acg_codegen_pkg::MaxEnds))
  `ACG_ASSERT_INIT(check_adv, AdvMax <= acg_codegen_pkg::MaxAdv)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(step_known, !$isunknown({step_valid_i, step_first_i, step_null_i}), clk_i, rst_ni)
  // After an epoch boundary the slot has ended: the next group belongs to a new slot.
  `ACG_ASSERT(first_after_cut, step_valid_i && cut_pending_q |-> step_first_i, clk_i, rst_ni)
  // The chip window holds every sample of the group and the next group's first chip when the
  // rate is within the specification's limit.
  `ACG_ASSERT(rate_in_window,
              step_valid_i |-> mult[L-1] <= phase_t'(64'(L) * acg_pkg::CodeRateMax), clk_i, rst_ni)
  // Short codes: a group with two period ends (and, at L = 8, three) occurs.
  `ACG_COVER(cover_two_period_ends, step_valid_i && !step_null_i && pend_m[1], clk_i, rst_ni)
  // The boundary select relies on after[] being a thermometer code.
  `ACG_ASSERT(cut_select_onehot, step_valid_i |-> $onehot(cut_onehot), clk_i, rst_ni)
  `ACG_ASSERT(chip_in_period, step_valid_i && !step_null_i |-> cur_state.chip <= cur_set.last_chip,
              clk_i, rst_ni)
`endif

endmodule
