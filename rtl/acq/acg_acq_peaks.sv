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
  logic  [ NumUnits-1:0] screen_pass;
  logic                  screened_d;
  logic                  screened_q;
  logic  [ NumUnits-1:0] waiting;
  logic  [ NumUnits-1:0] waiting_d;
  logic  [ NumUnits-1:0] waiting_q;
  logic  [ NumUnits-1:0] first_waiting;
  logic  [UnitWidth-1:0] first_idx;
  // Selection and insertion
  logic                  candidate_load;
  logic                  candidate_valid_d;
  logic                  candidate_valid_q;
  peak_t                 candidate_d;
  peak_t                 candidate_q;
  logic  [PeakCount-1:0] candidate_greater;
  logic  [PeakCount-1:0] list_valid_d;
  logic  [PeakCount-1:0] list_valid_q;
  peak_t [PeakCount-1:0] list_d;
  peak_t [PeakCount-1:0] list_q;
  logic                  list_load;
  // Floor
  logic  [     Levels:0] tree_valid_d;
  logic  [     Levels:0] tree_valid_q;
  logic  [ SumWidth-1:0] floor_sum_d;
  logic  [ SumWidth-1:0] floor_sum_q;
  logic                  floor_sum_load;

  // -------------------------------------------------------------------------------------------
  // Screening of a step: phase range and the current eighth entry
  // -------------------------------------------------------------------------------------------
  always_comb begin : screening
    for (int unsigned u = 0; u < NumUnits; u++) begin
      logic [HypWidth-1:0] hyp;
      logic                in_range;
      logic                beats;
      hyp            = hyp_of(in_addr_i, sec_of(in_step_i, UnitWidth'(u)), groups_i);
      in_range       = 32'(hyp) < 32'(phase_count_i);
      beats          = !list_valid_q[PeakCount-1] || (in_amp_i[u] > list_q[PeakCount-1].amp);
      screen_pass[u] = in_range && beats;
    end
  end

  // Waiting candidates: those screened in the step's first cycle, then those not yet selected.
  assign waiting = !in_valid_i ? '0 : screened_q ? waiting_q : screen_pass;

  always_comb begin : first_candidate
    first_waiting = '0;
    first_idx     = '0;
    for (int u = NumUnits - 1; u >= 0; u--) begin
      if (waiting[u]) begin
        first_waiting    = '0;
        first_waiting[u] = 1'b1;
        first_idx        = UnitWidth'(u);
      end
    end
  end

  assign in_ready_o = ((waiting & ~first_waiting) == '0);

  always_comb begin : candidate_wait
    screened_d = screened_q;
    waiting_d  = waiting_q;
    if (in_valid_i) begin
      screened_d = 1'b1;
      waiting_d  = waiting & ~first_waiting;
    end
    if (in_fire_i || clear_i) begin
      screened_d = 1'b0;
      waiting_d  = '0;
    end
  end

  `ACG_FF(screened_q, screened_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(waiting_q, waiting_d, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Selection: the first waiting candidate in dump order, read from the held step
  // -------------------------------------------------------------------------------------------
  always_comb begin : selection
    candidate_d.amp = in_amp_i[first_idx];
    candidate_d.at  = where_of(in_addr_i, entry_of(in_step_i, first_idx), groups_i);
  end

  always_comb begin : selection_valid
    candidate_load    = |waiting;
    candidate_valid_d = candidate_load && !clear_i;
  end

  `ACG_FF(candidate_valid_q, candidate_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(candidate_q, candidate_d, candidate_load, clk_i)

  // -------------------------------------------------------------------------------------------
  // Insertion: valid entries are a prefix sorted largest first, so candidate_greater is a
  // thermometer; an equal entry stays above the candidate; a candidate below every full entry is
  // dropped
  // -------------------------------------------------------------------------------------------
  always_comb begin : insertion
    for (int unsigned k = 0; k < PeakCount; k++) begin
      candidate_greater[k] = !list_valid_q[k] || (candidate_q.amp > list_q[k].amp);
    end
    list_d       = list_q;
    list_valid_d = list_valid_q;
    if (candidate_greater[0]) begin
      list_d[0]       = candidate_q;
      list_valid_d[0] = 1'b1;
    end
    for (int unsigned k = 1; k < PeakCount; k++) begin
      if (candidate_greater[k]) begin
        list_d[k]       = candidate_greater[k-1] ? list_q[k-1] : candidate_q;
        list_valid_d[k] = candidate_greater[k-1] ? list_valid_q[k-1] : 1'b1;
      end
    end
    list_load = candidate_valid_q;
    if (clear_i) begin
      list_valid_d = '0;
      list_load    = 1'b1;
    end
  end

  `ACG_FFL(list_valid_q, list_valid_d, list_load, '0, clk_i, rst_ni)
  `ACG_FFLNR(list_q, list_d, candidate_valid_q, clk_i)

  // -------------------------------------------------------------------------------------------
  // Floor sum: adder tree, level l holds U / 2^l sums of NcohWidth + l bits
  // -------------------------------------------------------------------------------------------
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Count = NumUnits >> l;
    localparam int unsigned Width = NcohWidth + l;

    logic [Count-1:0][Width-1:0] level_sum_d;
    logic [Count-1:0][Width-1:0] level_sum_q;
    logic                        load;

    if (l == 0) begin : gen_leaves
      assign level_sum_d = in_amp_i;
      assign load = in_fire_i;
    end else begin : gen_sums
      for (genvar k = 0; k < Count; k++) begin : gen_add
        assign level_sum_d[k] = Width'(gen_level[l-1].level_sum_q[2*k]) +
          Width'(gen_level[l-1].level_sum_q[2*k+1]);
      end
      assign load = tree_valid_q[l-1];
    end

    `ACG_FFLNR(level_sum_q, level_sum_d, load, clk_i)
  end

  always_comb begin : floor_sum
    floor_sum_d    = floor_sum_q + SumWidth'(gen_level[Levels].level_sum_q);
    floor_sum_load = tree_valid_q[Levels];
    if (clear_i) begin
      floor_sum_d    = '0;
      floor_sum_load = 1'b1;
    end
  end

  // A taken step enters the tree's leaves; each level's valid follows the one below.
  always_comb begin : tree_valid
    tree_valid_d = {tree_valid_q[Levels-1:0], in_fire_i};
    if (clear_i) begin
      tree_valid_d = '0;
    end
  end

  `ACG_FF(tree_valid_q, tree_valid_d, '0, clk_i, rst_ni)
  `ACG_FFL(floor_sum_q, floor_sum_d, floor_sum_load, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Result
  // -------------------------------------------------------------------------------------------
  always_comb begin : result
    res_count_o = '0;
    for (int unsigned k = 0; k < PeakCount; k++) begin
      res_count_o    = res_count_o + 4'(list_valid_q[k]);
      res_peaks_o[k] = '0;
      if (list_valid_q[k]) begin
        res_peaks_o[k].amp  = list_q[k].amp;
        res_peaks_o[k].code = 8'(list_q[k].at.code);
        res_peaks_o[k].bin  = 8'(list_q[k].at.bin);
        res_peaks_o[k].hyp  = 16'(list_q[k].at.hyp);
      end
    end
    res_floor_o = floor_sum_q[FloorShift+:32];
  end

  assign idle_o = !screened_q && !candidate_valid_q && !(|tree_valid_q);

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
    `ACG_ASSERT(valid_prefix, list_valid_q[k] |-> list_valid_q[k-1], clk_i, rst_ni)
    `ACG_ASSERT(sorted, list_valid_q[k] |-> list_q[k-1].amp >= list_q[k].amp, clk_i, rst_ni)
  end
  `ACG_ASSERT(sum_no_overflow, floor_sum_load && !clear_i |-> floor_sum_d >= floor_sum_q, clk_i,
              rst_ni)
  `ACG_COVER(cover_back_pressure, !in_ready_o, clk_i, rst_ni)
  `ACG_COVER(cover_full_list,
             list_valid_q[PeakCount-1] && candidate_valid_q && !candidate_greater[PeakCount-1],
             clk_i, rst_ni)
`endif

endmodule
