// Peak list and noise floor of the acquisition integrator, fed by the final dump of a dwell
// with U candidates N per step (entry e = p U + u of address d: section s = e / B, bin
// b = e mod B, code g = s / C, hypothesis h = (s mod C) T + T - 1 - d, C = S / G).
// Peak list: the eight largest N with h < phase_count, largest first; among equal values the
// one dumped first ranks higher. A step is screened in the first cycle it is presented: a
// candidate that is not strictly greater than the current eighth entry (while the list is full)
// is dropped; of the others, one per cycle in dump order is selected (priority encoder) from
// the step, which the dump holds, and then inserted (eight compares, thermometer position,
// shift). The list only grows, so screening against an older eighth entry drops nothing that
// could enter. in_ready_o is high when at most the one selected this cycle is left.
// Floor: the sum of every N of the map (all S T B hypotheses) in a pipelined adder tree, one
// add level per stage, and a 46-bit accumulator; F = sum >> log2(S T B).
// Latency: a surviving candidate enters the list 2 cycles after its selection starts; the
// floor sum is complete log2(U) + 1 cycles after the last step. idle_o: nothing pending.
// Handshakes: in_valid_i presents a step, held and stable until in_fire_i takes it (only while
// in_ready_o); clear_i empties list and sum.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_peaks #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NumUnits = acg_acq_pkg::amp_units(Cfg),
  localparam int unsigned NumSteps = acg_acq_pkg::dump_steps(Cfg),
  localparam int unsigned AddrWidth = $clog2(Cfg.gc_taps),
  localparam int unsigned StepWidth = (NumSteps > 1) ? $clog2(NumSteps) : 1,
  localparam int unsigned NcohWidth = acg_acq_pkg::NcohWidth,
  localparam int unsigned PeakCount = acg_acq_pkg::PeakCount
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Dump of a dwell's final map
  input logic clear_i,  // map starts
  input logic [acg_acq_pkg::CountWidth-1:0] phase_count_i,  // of the dwell
  input logic [1:0] groups_i,  // log2 G
  input logic in_valid_i,  // step presented
  input logic in_fire_i,  // step taken
  output logic in_ready_o,  // can take
  input logic [AddrWidth-1:0] in_addr_i,  // d
  input logic [StepWidth-1:0] in_step_i,  // p
  input logic [NumUnits-1:0][NcohWidth-1:0] in_amp_i,  // N
  output logic idle_o,  // drained
  // Result
  output logic [3:0] res_count_o,  // 0 .. 8
  output acg_acq_pkg::peak_rec_t [PeakCount-1:0] res_peaks_o,  // largest 1st
  output logic [31:0] res_floor_o  // F
);

  import acg_acq_pkg::*;

  localparam int unsigned NumSections = Cfg.gc_sections;
  localparam int unsigned NumBins = Cfg.doppler_bins;
  localparam int unsigned SecWidth = $clog2(NumSections);
  localparam int unsigned BinWidth = $clog2(NumBins);
  localparam int unsigned EntryWidth = $clog2(NumSections * NumBins);
  localparam int unsigned UnitWidth = $clog2(NumUnits);
  localparam int unsigned HypWidth = $clog2(NumSections * Cfg.gc_taps);
  localparam int unsigned Levels = UnitWidth;
  localparam int unsigned SumWidth = 46;
  localparam int unsigned FloorShift = $clog2(NumSections * Cfg.gc_taps * NumBins);

  typedef logic [NcohWidth-1:0] ncoh_t;

  typedef struct packed {
    logic [1:0]          code;
    logic [HypWidth-1:0] hyp;
    logic [BinWidth-1:0] bin;
  } where_t;

  typedef struct packed {
    ncoh_t  amp;
    where_t at;
  } peak_t;

  // Entry e = p U + u of a step.
  function automatic logic [EntryWidth-1:0] entry_of(logic [StepWidth-1:0] p,
                                                     logic [UnitWidth-1:0] u);
    return EntryWidth'((32'(p) << UnitWidth) | 32'(u));
  endfunction

  // Section s = e / B of entry e = p U + u.
  function automatic logic [SecWidth-1:0] sec_of(logic [StepWidth-1:0] p, logic [UnitWidth-1:0] u);
    return SecWidth'(((32'(p) << UnitWidth) | 32'(u)) >> BinWidth);
  endfunction

  // Hypothesis h = (s mod C) T + T - 1 - d of section s at address d.
  function automatic logic [HypWidth-1:0] hyp_of(logic [AddrWidth-1:0] d, logic [SecWidth-1:0] s,
                                                 logic [1:0] groups);
    logic [SecWidth-1:0] chain_mask;
    chain_mask = {SecWidth{1'b1}} >> groups;
    return {s & chain_mask, ~d};
  endfunction

  // Code, hypothesis and bin of entry e at address d.
  function automatic where_t where_of(logic [AddrWidth-1:0] d, logic [EntryWidth-1:0] e,
                                      logic [1:0] groups);
    logic   [SecWidth-1:0] s;
    where_t                at;
    s       = e[EntryWidth-1-:SecWidth];
    at.bin  = e[BinWidth-1:0];
    at.code = 2'(s >> (SecWidth - 32'(groups)));
    at.hyp  = hyp_of(d, s, groups);
    return at;
  endfunction

  // Candidate screening
  logic  [ NumUnits-1:0] screen;
  logic                  screened_d;
  logic                  screened_q;
  logic  [ NumUnits-1:0] mask;
  logic  [ NumUnits-1:0] mask_d;
  logic  [ NumUnits-1:0] mask_q;
  logic  [ NumUnits-1:0] lowest;
  logic  [UnitWidth-1:0] lowest_idx;
  // Selection and insertion
  logic                  sel_valid_q;
  peak_t                 sel_d;
  peak_t                 sel_q;
  logic  [PeakCount-1:0] gt;
  logic  [PeakCount-1:0] ent_valid_d;
  logic  [PeakCount-1:0] ent_valid_q;
  peak_t [PeakCount-1:0] ent_d;
  peak_t [PeakCount-1:0] ent_q;
  logic                  ent_load;
  // Floor
  logic  [     Levels:0] tree_valid_q;
  logic  [ SumWidth-1:0] sum_d;
  logic  [ SumWidth-1:0] sum_q;
  logic                  sum_load;

  // -------------------------------------------------------------------------------------------
  // Screening of a step: phase range and the current eighth entry
  // -------------------------------------------------------------------------------------------
  always_comb begin : screening
    for (int unsigned u = 0; u < NumUnits; u++) begin
      logic [HypWidth-1:0] hyp;
      logic                in_range;
      logic                beats;
      hyp       = hyp_of(in_addr_i, sec_of(in_step_i, UnitWidth'(u)), groups_i);
      in_range  = 32'(hyp) < 32'(phase_count_i);
      beats     = !ent_valid_q[PeakCount-1] || (in_amp_i[u] > ent_q[PeakCount-1].amp);
      screen[u] = in_range && beats;
    end
  end

  // Waiting candidates: the screen in the step's first cycle, then those not yet selected.
  assign mask = !in_valid_i ? '0 : screened_q ? mask_q : screen;

  always_comb begin : lowest_candidate
    lowest     = '0;
    lowest_idx = '0;
    for (int u = NumUnits - 1; u >= 0; u--) begin
      if (mask[u]) begin
        lowest     = '0;
        lowest[u]  = 1'b1;
        lowest_idx = UnitWidth'(u);
      end
    end
  end

  assign in_ready_o = ((mask & ~lowest) == '0);

  always_comb begin : candidate_mask
    screened_d = screened_q;
    mask_d     = mask_q;
    if (in_valid_i) begin
      screened_d = 1'b1;
      mask_d     = mask & ~lowest;
    end
    if (in_fire_i || clear_i) begin
      screened_d = 1'b0;
      mask_d     = '0;
    end
  end

  `ACG_FF(screened_q, screened_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(mask_q, mask_d, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Selection: the first waiting candidate in dump order, read from the held step
  // -------------------------------------------------------------------------------------------
  always_comb begin : selection
    sel_d.amp = in_amp_i[lowest_idx];
    sel_d.at  = where_of(in_addr_i, entry_of(in_step_i, lowest_idx), groups_i);
  end

  `ACG_FF(sel_valid_q, (|mask) && !clear_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(sel_q, sel_d, |mask, clk_i)

  // -------------------------------------------------------------------------------------------
  // Insertion: valid entries are a prefix sorted largest first, so gt is a thermometer; an
  // equal entry stays above the candidate; a candidate below every full entry is dropped
  // -------------------------------------------------------------------------------------------
  always_comb begin : insertion
    for (int unsigned k = 0; k < PeakCount; k++) begin
      gt[k] = !ent_valid_q[k] || (sel_q.amp > ent_q[k].amp);
    end
    ent_d       = ent_q;
    ent_valid_d = ent_valid_q;
    if (gt[0]) begin
      ent_d[0]       = sel_q;
      ent_valid_d[0] = 1'b1;
    end
    for (int unsigned k = 1; k < PeakCount; k++) begin
      if (gt[k]) begin
        ent_d[k]       = gt[k-1] ? ent_q[k-1] : sel_q;
        ent_valid_d[k] = gt[k-1] ? ent_valid_q[k-1] : 1'b1;
      end
    end
    ent_load = sel_valid_q;
    if (clear_i) begin
      ent_valid_d = '0;
      ent_load    = 1'b1;
    end
  end

  `ACG_FFL(ent_valid_q, ent_valid_d, ent_load, '0, clk_i, rst_ni)
  `ACG_FFLNR(ent_q, ent_d, sel_valid_q, clk_i)

  // -------------------------------------------------------------------------------------------
  // Floor sum: adder tree, level l holds U / 2^l sums of NcohWidth + l bits
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Count = NumUnits >> l;
    localparam int unsigned Width = NcohWidth + l;

    logic [Count-1:0][Width-1:0] val_d;
    logic [Count-1:0][Width-1:0] val_q;
    logic                        load;

    if (l == 0) begin : gen_leaves
      assign val_d = in_amp_i;
      assign load  = in_fire_i;
    end else begin : gen_sums
      for (genvar k = 0; k < Count; k++) begin : gen_add
        assign val_d[k] = Width'(gen_level[l-1].val_q[2*k]) + Width'(gen_level[l-1].val_q[2*k+1]);
      end
      assign load = tree_valid_q[l-1];
    end

    `ACG_FFLNR(val_q, val_d, load, clk_i)
  end

  always_comb begin : floor_sum
    sum_d    = sum_q + SumWidth'(gen_level[Levels].val_q);
    sum_load = tree_valid_q[Levels];
    if (clear_i) begin
      sum_d    = '0;
      sum_load = 1'b1;
    end
  end

  `ACG_FF(tree_valid_q, clear_i ? '0 : {tree_valid_q[Levels-1:0], in_fire_i}, '0, clk_i, rst_ni)
  `ACG_FFL(sum_q, sum_d, sum_load, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Result
  // -------------------------------------------------------------------------------------------
  always_comb begin : result
    res_count_o = '0;
    for (int unsigned k = 0; k < PeakCount; k++) begin
      res_count_o    = res_count_o + 4'(ent_valid_q[k]);
      res_peaks_o[k] = '0;
      if (ent_valid_q[k]) begin
        res_peaks_o[k].amp  = ent_q[k].amp;
        res_peaks_o[k].code = 8'(ent_q[k].at.code);
        res_peaks_o[k].bin  = 8'(ent_q[k].at.bin);
        res_peaks_o[k].hyp  = 16'(ent_q[k].at.hyp);
      end
    end
    res_floor_o = sum_q[FloorShift+:32];
  end

  assign idle_o = !screened_q && !sel_valid_q && !(|tree_valid_q);

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_units, (NumUnits >= 2) && acg_pkg::acg_is_pow2(NumUnits))
  `ACG_ASSERT_INIT(check_sum_width, FloorShift + 32 <= SumWidth)
  `ACG_ASSERT_INIT(check_hyp_width, HypWidth <= 16)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(control_known, !$isunknown({clear_i, in_valid_i, in_fire_i}), clk_i, rst_ni)
  `ACG_ASSERT(fire_only_presented, in_fire_i |-> in_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(step_held, in_valid_i && !in_fire_i |=> in_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(step_stable, in_valid_i && !in_fire_i |=> $stable({in_addr_i, in_step_i, in_amp_i,
                                                                 groups_i, phase_count_i}), clk_i,
              rst_ni)
  `ACG_ASSERT(fire_when_ready, in_fire_i |-> in_ready_o, clk_i, rst_ni)
  `ACG_ASSERT(no_clear_while_busy, clear_i |-> idle_o, clk_i, rst_ni)
  // The list stays a sorted prefix.
  for (genvar k = 1; k < PeakCount; k++) begin : gen_list_checks
    `ACG_ASSERT(valid_prefix, ent_valid_q[k] |-> ent_valid_q[k-1], clk_i, rst_ni)
    `ACG_ASSERT(sorted, ent_valid_q[k] |-> ent_q[k-1].amp >= ent_q[k].amp, clk_i, rst_ni)
  end
  `ACG_ASSERT(sum_no_overflow, sum_load && !clear_i |-> sum_d >= sum_q, clk_i, rst_ni)
  `ACG_COVER(cover_back_pressure, !in_ready_o, clk_i, rst_ni)
  `ACG_COVER(cover_full_list, ent_valid_q[PeakCount-1] && sel_valid_q && !gt[PeakCount-1], clk_i,
             rst_ni)
`endif

endmodule
