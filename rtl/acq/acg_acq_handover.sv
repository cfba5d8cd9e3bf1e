// Acquisition handover: start values of a confirmed signal, channel allocation and the
// ChanCmdHandover command to the channel's scheduler (the acquisition unit's specification,
// section Confirmation and handover: Channel allocation, Race with a host release, Handover
// latency). A request carries the confirmation peak (g, h1, b1), n1, m_w, p_w, the job's fields
// and the cycles since the job was confirmed. The start values (start_idx = n1 + A (m_w - h1 +
// T - 1), carr_rate = dopp_centre + (b1 - B/2) dopp_step) take CalcSteps cycles, one add each.
// Meanwhile the vector pool AND free state AND NOT tried goes through a registered priority
// encoder (SearchLatency cycles: the vector, groups of 16, the lowest group). The lowest
// candidate gets the command on lane c mod NL; a refusal marks it tried and the search runs
// again; no candidate left answers NoChannel. HandedOver or HoCfgError: the scheduler answers
// a START one cycle after it took effect, so the channel's state in the cycle of the done pulse
// is already the result (ChanStarting, or ChanCfgError for an illegal configuration); that
// state is sampled there, never later or earlier, and is asserted to be one of the two.
// Latency: the command is offered CalcSteps + 1 cycles after the request at the earliest; a
// refusal costs SearchLatency + 1 cycles; done one cycle after the scheduler's done. lat_valid_o
// pulses at the first grant of the handed-over channel with the cycles from the confirmation
// to that grant, saturating. Handshakes: req valid/ready; cmd valid/ready per lane, valid held
// until ready, one command outstanding; the answers and grants are one-cycle pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_handover #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type host_cmd_t = logic,  // channel command: op, chan, cfg, start, shadow
  parameter type chan_idx_t = logic,  // global channel index
  localparam int unsigned NL = Cfg.num_lanes,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned NLoc = NC / NL
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Request from the job sequencer (the cycle the job is confirmed)
  input logic req_valid_i,  // a confirmed job
  output logic req_ready_o,  // no handover in progress
  input acg_pkg::sample_idx_t req_n1_i,  // start index of the confirmation dwell
  input acg_acq_pkg::acq_rate_e req_rate_i,  // correlator rate (A = 4 >> rate)
  input logic [15:0] req_hyp_i,  // confirmation peak 0: hypothesis h1
  input logic [7:0] req_bin_i,  // and bin b1
  input logic [31:0] req_wrap_m_i,  // first period start m_w of code g
  input logic [acg_pkg::CodeChipWidth-1:0] req_wrap_chip_i,  // p_w: chip
  input logic [acg_pkg::CodeFracWidth-1:0] req_wrap_frac_i,  // p_w: fraction
  input logic [acg_pkg::CodeRateWidth-1:0] req_code_rate_i,  // descriptor code_rate
  input logic [31:0] req_dopp_centre_i,  // descriptor dopp_centre
  input logic [31:0] req_dopp_step_i,  // descriptor dopp_step
  input logic req_band_i,  // the job's band
  input acg_acq_pkg::job_code_t req_code_i,  // code description g
  input logic [31:0] req_conf_age_i,  // cycles since the job was confirmed, saturating
  input acg_acq_pkg::ho_template_t [acg_acq_pkg::NumTemplates-1:0] templates_i,
  // Answer to the job sequencer
  output logic done_o,  // the handover ended (pulse)
  output acg_acq_pkg::acq_status_e status_o,  // HandedOver, HoCfgError or NoChannel
  output logic [15:0] chan_o,  // the channel, NoChannel for none
  output acg_pkg::sample_idx_t start_idx_o,  // the start index sent, 0 for none
  // Channel states and pool
  input logic [NC-1:0] pool_i,  // ACQ_HO_POOL bit per global channel
  input acg_pkg::chan_state_e [NL-1:0][NLoc-1:0] chan_state_i,  // local k of lane l: k NL + l
  // Handover commands to the schedulers
  output logic [NL-1:0] cmd_valid_o,  // a command for lane l
  input logic [NL-1:0] cmd_ready_i,
  output host_cmd_t cmd_o,  // op = ChanCmdHandover
  input logic [NL-1:0] cmd_done_i,  // the command was executed (pulse)
  input logic [NL-1:0] cmd_refused_i,  // the command was refused (pulse)
  // First slot grants
  input logic [NL-1:0] grant_first_i,  // a grant with first = 1 was taken on lane l
  input chan_idx_t [NL-1:0] grant_chan_i,  // its channel
  // Handover latency
  output logic lat_valid_o,  // ACQ_HO_LATENCY update (pulse)
  output logic [31:0] lat_o  // cycles from the confirmation to the first grant
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned T = Cfg.gc_taps;
  localparam int unsigned B = Cfg.doppler_bins;
  localparam int unsigned ChanWidth = $clog2(NC);
  localparam int unsigned LocalWidth = (NLoc > 1) ? $clog2(NLoc) : 1;
  localparam int unsigned LaneWidth = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned GroupSize = (NC < 16) ? NC : 16;
  localparam int unsigned NumGroups = NC / GroupSize;
  localparam int unsigned GroupIdxWidth = $clog2(GroupSize);
  localparam int unsigned GroupSelWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  // |b1 - B/2| <= B/2: bits of that magnitude, one add per bit.
  localparam int unsigned MagBits = $clog2(B / 2 + 1);
  localparam int unsigned CalcSteps = MagBits + 1;
  localparam int unsigned StepWidth = $clog2(CalcSteps + 1);
  // Registers between the tried vector and the selection: candidates, groups, selection.
  localparam int unsigned SearchLatency = 3;
  localparam int unsigned DiffWidth = 34;  // m_w + T - 1 - h1, non-negative

  typedef logic [NC-1:0] chan_vec_t;
  typedef logic [ChanWidth-1:0] chan_t;

  // Handover sequence.
  typedef enum logic [2:0] {
    HoIdle   = 3'd0,  // wait for a confirmed job
    HoCalc   = 3'd1,  // start values, one add per cycle; the first search runs meanwhile
    HoSearch = 3'd2,  // wait for the encoder to reflect the tried vector, then choose
    HoCmd    = 3'd3,  // command offered to the channel's lane
    HoWait   = 3'd4,  // wait for the scheduler's answer
    HoCheck  = 3'd5   // executed: the channel state tells HandedOver from HoCfgError
  } ho_state_e;

  ho_state_e                        state_d;
  ho_state_e                        state_q;
  logic         [    StepWidth-1:0] step_d;
  logic         [    StepWidth-1:0] step_q;
  logic         [              1:0] settle_d;
  logic         [              1:0] settle_q;
  chan_vec_t                        tried_d;
  chan_vec_t                        tried_q;
  chan_t                            chan_d;
  chan_t                            chan_q;
  logic                             done_d;
  acq_status_e                      status_d;
  logic                             accept;

  // Request fields, held for the whole handover.
  sample_idx_t                      n1_q;
  acq_rate_e                        rate_q;
  logic         [             15:0] hyp_q;
  logic         [              7:0] bin_q;
  logic         [             31:0] wrap_m_q;
  logic         [CodeChipWidth-1:0] wrap_chip_q;
  logic         [CodeFracWidth-1:0] wrap_frac_q;
  logic         [CodeRateWidth-1:0] code_rate_q;
  logic         [             31:0] dopp_centre_q;
  logic         [             31:0] dopp_step_q;
  logic                             band_q;
  job_code_t                        code_q;
  ho_template_t                     template_d;
  ho_template_t                     template_q;

  assign req_ready_o = (state_q == HoIdle);
  assign accept      = req_valid_i && req_ready_o;
  // The template is taken with the request, so that a template write cannot change a command
  // on offer.
  assign template_d  = templates_i[req_code_i.templ];

  `ACG_FFLNR(n1_q, req_n1_i, accept, clk_i)
  `ACG_FFLNR(rate_q, req_rate_i, accept, clk_i)
  `ACG_FFLNR(hyp_q, req_hyp_i, accept, clk_i)
  `ACG_FFLNR(bin_q, req_bin_i, accept, clk_i)
  `ACG_FFLNR(wrap_m_q, req_wrap_m_i, accept, clk_i)
  `ACG_FFLNR(wrap_chip_q, req_wrap_chip_i, accept, clk_i)
  `ACG_FFLNR(wrap_frac_q, req_wrap_frac_i, accept, clk_i)
  `ACG_FFLNR(code_rate_q, req_code_rate_i, accept, clk_i)
  `ACG_FFLNR(dopp_centre_q, req_dopp_centre_i, accept, clk_i)
  `ACG_FFLNR(dopp_step_q, req_dopp_step_i, accept, clk_i)
  `ACG_FFLNR(band_q, req_band_i, accept, clk_i)
  `ACG_FFLNR(code_q, req_code_i, accept, clk_i)
  `ACG_FFLNR(template_q, template_d, accept, clk_i)

  // The template index is used with the request.
  logic unused_code_templ;
  assign unused_code_templ = ^code_q.templ;

  // ---------------------------------------------------------------------------------------------
  // Start values: one add per step
  // ---------------------------------------------------------------------------------------------
  logic        [   DiffWidth-1:0] diff_d;
  logic        [   DiffWidth-1:0] diff_q;
  sample_idx_t                    start_d;
  sample_idx_t                    start_q;
  logic        [            31:0] carr_off_d;
  logic        [            31:0] carr_off_q;
  logic        [            31:0] carr_d;
  logic        [            31:0] carr_q;
  logic        [     MagBits-1:0] bin_mag;
  logic                           bin_neg;
  logic        [2**StepWidth-1:0] bin_bits;

  always_comb begin : start_values
    logic signed [8:0] bin_off;
    bin_off = $signed({1'b0, bin_q}) - $signed(9'(B / 2));
    bin_neg = bin_off[8];
    bin_mag = MagBits'(bin_neg ? -bin_off : bin_off);
    bin_bits = (2 ** StepWidth)'(bin_mag);
    diff_d = diff_q;
    start_d = start_q;
    carr_off_d = carr_off_q;
    carr_d = carr_q;
    if (state_q == HoCalc) begin
      if (step_q == '0) begin
        diff_d = DiffWidth'(wrap_m_q) + DiffWidth'(T - 1) - DiffWidth'(hyp_q);
        carr_off_d = '0;
      end
      if (step_q == StepWidth'(1)) begin
        // A diff: A = 4 >> rate band samples per correlator sample.
        start_d = n1_q + (SampleIdxWidth'(diff_q) << (2 - 32'(rate_q)));
      end
      // |b1 - B/2| dopp_step, one shifted partial product per step.
      if (32'(step_q) < MagBits) begin
        carr_off_d = ((step_q == '0) ? 32'd0 : carr_off_q)
                   + (bin_bits[step_q] ? (dopp_step_q << step_q) : 32'd0);
      end
      if (32'(step_q) == MagBits) begin
        carr_d = bin_neg ? (dopp_centre_q - carr_off_q) : (dopp_centre_q + carr_off_q);
      end
    end
  end

  `ACG_FFLNR(diff_q, diff_d, state_q == HoCalc, clk_i)
  `ACG_FFLNR(start_q, start_d, state_q == HoCalc, clk_i)
  `ACG_FFLNR(carr_off_q, carr_off_d, state_q == HoCalc, clk_i)
  `ACG_FFLNR(carr_q, carr_d, state_q == HoCalc, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Candidate search: registered vector, groups of GroupSize, lowest group
  // ---------------------------------------------------------------------------------------------
  chan_vec_t                                        free_q;
  chan_vec_t                                        cand_q;
  logic      [    NumGroups-1:0]                    group_any_d;
  logic      [    NumGroups-1:0]                    group_any_q;
  logic      [    NumGroups-1:0][GroupIdxWidth-1:0] group_idx_d;
  logic      [    NumGroups-1:0][GroupIdxWidth-1:0] group_idx_q;
  logic                                             sel_any;
  logic      [GroupSelWidth-1:0]                    sel_group;
  logic                                             sel_valid_q;
  chan_t                                            sel_chan_q;

  chan_vec_t                                        free_d;
  chan_vec_t                                        cand_d;

  for (genvar c = 0; c < NC; c++) begin : gen_chan_state
    assign free_d[c] = chan_state_i[c%NL][c/NL] inside {ChanIdle, ChanOverrun, ChanCfgError};
  end

  assign cand_d = pool_i & free_q & ~tried_q;

  `ACG_FF(free_q, free_d, '0, clk_i, rst_ni)
  `ACG_FF(cand_q, cand_d, '0, clk_i, rst_ni)

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    logic [GroupSize-1:0] gnt;
    acg_arb_fixed #(
      .N(GroupSize)
    ) i_group (
      .req_i    (cand_q[g*GroupSize+:GroupSize]),
      .gnt_o    (gnt),
      .gnt_idx_o(group_idx_d[g]),
      .valid_o  (group_any_d[g])
    );
    logic unused_gnt;
    assign unused_gnt = ^gnt;
  end

  `ACG_FF(group_any_q, group_any_d, '0, clk_i, rst_ni)
  `ACG_FF(group_idx_q, group_idx_d, '0, clk_i, rst_ni)

  logic [NumGroups-1:0] sel_gnt;

  acg_arb_fixed #(
    .N(NumGroups)
  ) i_group_sel (
    .req_i    (group_any_q),
    .gnt_o    (sel_gnt),
    .gnt_idx_o(sel_group),
    .valid_o  (sel_any)
  );

  logic unused_sel_gnt;
  assign unused_sel_gnt = ^sel_gnt;

  chan_t sel_chan_d;

  // GroupSize is a power of two: the channel is the group number above the index in the group.
  assign sel_chan_d = ChanWidth'(32'(sel_group) * GroupSize + 32'(group_idx_q[sel_group]));

  `ACG_FF(sel_valid_q, sel_any, 1'b0, clk_i, rst_ni)
  `ACG_FF(sel_chan_q, sel_chan_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Handover sequence
  // ---------------------------------------------------------------------------------------------
  logic        [ LaneWidth-1:0] lane;
  logic        [LocalWidth-1:0] local_idx;
  logic                         lane_ready;
  logic                         lane_done;
  logic                         lane_refused;
  chan_state_e                  done_state;
  logic                         cfg_error_d;
  logic                         cfg_error_q;

  // NL is 1 or 2: the lane is the channel's low bit, or 0, and the local index the rest.
  assign lane         = LaneWidth'(chan_q) & LaneWidth'(NL - 1);
  assign local_idx    = LocalWidth'(chan_q >> (NL - 1));
  assign lane_ready   = cmd_ready_i[lane];
  assign lane_done    = cmd_done_i[lane];
  assign lane_refused = cmd_refused_i[lane];
  // The commanded channel's state: read in the cycle of the scheduler's done pulse, when it
  // shows the START's result.
  assign done_state   = chan_state_i[lane][local_idx];

  always_comb begin : sequence_next
    state_d     = state_q;
    step_d      = step_q;
    settle_d    = (settle_q != '0) ? settle_q - 1'b1 : '0;
    tried_d     = tried_q;
    chan_d      = chan_q;
    done_d      = 1'b0;
    status_d    = AcqHandedOver;
    cfg_error_d = cfg_error_q;
    case (state_q)
      HoIdle: begin
        if (accept) begin
          state_d  = HoCalc;
          step_d   = '0;
          tried_d  = '0;
          settle_d = 2'(SearchLatency);
        end
      end
      HoCalc: begin
        step_d = step_q + 1'b1;
        if (32'(step_q) == CalcSteps - 1) begin
          state_d = HoSearch;
        end
      end
      HoSearch: begin
        if (settle_q == '0) begin
          if (sel_valid_q) begin
            state_d = HoCmd;
            chan_d  = sel_chan_q;
          end else begin
            state_d  = HoIdle;
            done_d   = 1'b1;
            status_d = AcqNoChannel;
          end
        end
      end
      HoCmd: begin
        if (lane_ready) begin
          state_d = HoWait;
        end
      end
      HoWait: begin
        if (lane_refused) begin
          // Taken or released since the choice: the next candidate.
          state_d         = HoSearch;
          tried_d[chan_q] = 1'b1;
          settle_d        = 2'(SearchLatency);
        end else if (lane_done) begin
          state_d     = HoCheck;
          cfg_error_d = (done_state == ChanCfgError);
        end
      end
      HoCheck: begin
        state_d  = HoIdle;
        done_d   = 1'b1;
        status_d = cfg_error_q ? AcqHoCfgError : AcqHandedOver;
      end
      default: state_d = HoIdle;
    endcase
  end

  `ACG_FF(state_q, state_d, HoIdle, clk_i, rst_ni)
  `ACG_FF(step_q, step_d, '0, clk_i, rst_ni)
  `ACG_FF(settle_q, settle_d, '0, clk_i, rst_ni)
  `ACG_FF(tried_q, tried_d, '0, clk_i, rst_ni)
  `ACG_FF(chan_q, chan_d, '0, clk_i, rst_ni)
  `ACG_FF(cfg_error_q, cfg_error_d, 1'b0, clk_i, rst_ni)

  // The answer: channel and start index only when a channel took the command.
  logic        [15:0] chan_ans_d;
  sample_idx_t        start_ans_d;

  always_comb begin : answer
    chan_ans_d  = 16'(chan_q);
    start_ans_d = start_q;
    if (status_d == AcqNoChannel) begin
      chan_ans_d  = NoChannel;
      start_ans_d = '0;
    end
  end

  `ACG_FF(done_o, done_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(status_o, status_d, done_d, AcqNoChannel, clk_i, rst_ni)
  `ACG_FFL(chan_o, chan_ans_d, done_d, NoChannel, clk_i, rst_ni)
  `ACG_FFL(start_idx_o, start_ans_d, done_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Command: ChanCmdHandover with the description's configuration and the template's fields
  // ---------------------------------------------------------------------------------------------
  always_comb begin : command
    cmd_o = '0;
    cmd_o.op = ChanCmdHandover;
    cmd_o.chan = chan_idx_t'(chan_q);
    cmd_o.cfg.band = band_q;
    cmd_o.cfg.code_src = code_q.code_src;
    cmd_o.cfg.mcode_slot = code_q.mcode_slot;
    cmd_o.cfg.code_len = code_q.code_len;
    // The description's bits as they are: for a memory code the LFSR fields hold its address
    // bits, which a memory-code channel does not use.
    cmd_o.cfg.lfsr_a_len = code_q.a_len;
    cmd_o.cfg.lfsr_a_taps = code_q.a_taps;
    cmd_o.cfg.lfsr_a_init = code_q.a_init;
    cmd_o.cfg.lfsr_a_short = code_q.a_short;
    cmd_o.cfg.lfsr_b_len = code_q.b_len;
    cmd_o.cfg.lfsr_b_taps = code_q.b_taps;
    cmd_o.cfg.lfsr_b_init = code_q.b_init;
    cmd_o.cfg.boc_en = code_q.boc_en;
    cmd_o.cfg.sec_len = template_q.sec_len;
    cmd_o.cfg.sec_code = template_q.sec_code;
    cmd_o.cfg.epoch_periods = template_q.epoch_periods;
    cmd_o.cfg.loop_closed = template_q.loop_closed;
    cmd_o.start.start_idx = start_q;
    cmd_o.start.code_chip = wrap_chip_q;
    cmd_o.start.code_frac = wrap_frac_q;
    cmd_o.start.sec_idx = '0;
    cmd_o.start.period_idx = '0;
    cmd_o.start.carr_phase = '0;
    cmd_o.shadow.code_rate = code_rate_q;
    cmd_o.shadow.carr_rate = carr_q;
    cmd_o.shadow.profile = template_q.profile;
    cmd_o.shadow.tap_spacing = template_q.tap_spacing;
  end

  for (genvar l = 0; l < NL; l++) begin : gen_cmd_valid
    assign cmd_valid_o[l] = (state_q == HoCmd) && (32'(lane) == l);
  end

  // ---------------------------------------------------------------------------------------------
  // Handover latency: from the confirmation to the first grant of the handed-over channel. The
  // request brings the cycles from the confirmation to the request's cycle, so the count at a
  // cycle is that cycle's distance from the confirmation.
  // ---------------------------------------------------------------------------------------------
  logic [31:0] lat_base;
  logic [31:0] lat_cnt_d;
  logic [31:0] lat_cnt_q;
  logic        armed_d;
  logic        armed_q;
  logic        grant_hit;
  logic        lat_valid_d;

  always_comb begin : latency
    grant_hit = 1'b0;
    for (int unsigned l = 0; l < NL; l++) begin
      if (grant_first_i[l] && (ChanWidth'(grant_chan_i[l]) == chan_q)) begin
        grant_hit = 1'b1;
      end
    end
    // A new confirmation restarts the measurement.
    lat_base    = accept ? req_conf_age_i : lat_cnt_q;
    lat_cnt_d   = (lat_base != '1) ? lat_base + 1'b1 : lat_base;
    armed_d     = armed_q;
    lat_valid_d = 1'b0;
    if (armed_q && grant_hit) begin
      armed_d     = 1'b0;
      lat_valid_d = 1'b1;
    end
    if ((state_q == HoCheck) && !cfg_error_q) begin
      armed_d = 1'b1;
    end
    if (accept) begin
      armed_d = 1'b0;
    end
  end

  `ACG_FF(lat_cnt_q, lat_cnt_d, '0, clk_i, rst_ni)
  `ACG_FF(armed_q, armed_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(lat_valid_o, lat_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(lat_o, lat_cnt_q, lat_valid_d, '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_groups, NumGroups * GroupSize == NC)
  `ACG_ASSERT_INIT(check_chan_width, $bits(chan_idx_t) == ChanWidth)
  `ACG_ASSERT_INIT(check_lanes, (NL == 1) || (NL == 2))
  `ACG_ASSERT_INIT(check_steps, CalcSteps >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(ctrl_known, !$isunknown({req_valid_i, cmd_ready_i, cmd_done_i, cmd_refused_i,
                                       grant_first_i}), clk_i, rst_ni)
  `ACG_ASSERT(state_legal, state_q inside {HoIdle, HoCalc, HoSearch, HoCmd, HoWait, HoCheck},
              clk_i, rst_ni)
  // Valid held until ready, payload stable, at most one lane offered.
  `ACG_ASSERT(cmd_onehot, $onehot0(cmd_valid_o), clk_i, rst_ni)
  `ACG_ASSERT(cmd_held, (cmd_valid_o & ~cmd_ready_i) != '0 |=> (cmd_valid_o == $past(cmd_valid_o)),
              clk_i, rst_ni)
  `ACG_ASSERT(cmd_stable, (cmd_valid_o & ~cmd_ready_i) != '0 |=> $stable(cmd_o), clk_i, rst_ni)
  // One command outstanding: answers only for the command in flight, never both at once.
  `ACG_ASSUME(answer_expected, (cmd_done_i | cmd_refused_i) != '0 |-> (state_q == HoWait), clk_i,
              rst_ni)
  logic [NL-1:0] answers;
  assign answers = cmd_done_i | cmd_refused_i;
  `ACG_ASSUME(answer_lane, (answers & ~(NL'(1) << lane)) == '0, clk_i, rst_ni)
  `ACG_ASSUME(answer_onehot, !(lane_done && lane_refused), clk_i, rst_ni)
  // The command goes to a candidate: in the pool, not tried.
  `ACG_ASSERT(cmd_to_candidate,
              (state_q == HoSearch) && (state_d == HoCmd) |-> !tried_q[sel_chan_q], clk_i, rst_ni)
  `ACG_ASSERT(done_status_legal,
              done_o |-> status_o inside {AcqHandedOver, AcqHoCfgError, AcqNoChannel}, clk_i,
              rst_ni)
  logic calc_ok;
  assign calc_ok = (DiffWidth'(wrap_m_q) + DiffWidth'(T - 1) >= DiffWidth'(hyp_q));
  `ACG_ASSERT(calc_no_overflow, (state_q == HoCalc) && (step_q == '0) |-> calc_ok, clk_i, rst_ni)
  // The scheduler's done pulse of a START comes with the channel's new state.
  logic start_done;
  assign start_done = (state_q == HoWait) && lane_done && !lane_refused;
  `ACG_ASSERT(done_state_settled, start_done |-> done_state inside {ChanStarting, ChanCfgError},
              clk_i, rst_ni)
  `ACG_ASSERT(done_state_not_idle, start_done |-> done_state != ChanIdle, clk_i, rst_ni)
  // The settle counter: loaded with SearchLatency at a request or a refusal only, then down by
  // one to 0, where it stays.
  logic settle_legal;
  assign settle_legal = (settle_d == 2'(SearchLatency)) || (settle_d == settle_q - 2'd1)
                     || ((settle_d == '0) && (settle_q == '0));
  `ACG_ASSERT(settle_bound, settle_legal, clk_i, rst_ni)
  `ACG_ASSERT(settle_reload,
              (settle_d > settle_q) |-> accept || ((state_q == HoWait) && lane_refused), clk_i,
              rst_ni)
  `ACG_ASSERT(settle_in_search, (settle_q != '0) |-> (state_q inside {HoCalc, HoSearch}), clk_i,
              rst_ni)
  // The tried vector: empty at the start of a handover, one channel more per refusal, and the
  // commanded channel is never one tried before.
  `ACG_ASSERT(tried_clear, accept |=> (tried_q == '0), clk_i, rst_ni)
  `ACG_ASSERT(tried_one_more, $onehot0(tried_d & ~tried_q)
              && ((tried_q & ~tried_d) == '0) || accept, clk_i, rst_ni)
  `ACG_ASSERT(tried_not_offered, (state_q == HoCmd) |-> !tried_q[chan_q], clk_i, rst_ni)
  `ACG_ASSERT(tried_only_refused,
              (tried_d != tried_q) && !accept |-> (state_q == HoWait) && lane_refused, clk_i,
              rst_ni)
  `ACG_COVER(cover_refused, (state_q == HoWait) && lane_refused, clk_i, rst_ni)
  `ACG_COVER(cover_no_channel, done_o && (status_o == AcqNoChannel), clk_i, rst_ni)
  `ACG_COVER(cover_latency, lat_valid_o, clk_i, rst_ni)
`endif

endmodule
