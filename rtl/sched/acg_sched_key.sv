// EDF keys of one lane's scheduler: time base, band sample periods, key pipeline, ageing sweep.
//
// Function: now_key_o is a free-running time in units of 2^KeyUnitLog2 core cycles. Each band's
// sample period is measured as the core cycles between two crossings of a multiple of
// 2^PeriodFracBits samples by its write index (5 D cycles per sample until the first
// measurement of a run). A channel with its re-key flag set (the lowest index first) is read
// from the pointer RAM when the read port is free, and its key is computed as the time at which
// the samples it waits for are written: now + (next_idx + need L - wr_idx) x period, clamped to
// KeyAheadMax ahead. The ageing sweep visits one channel per cycle and moves a key that lags
// now by more than KeyAgeMax up to now - KeyAgeMax, which keeps every valid key within half the
// modular key range.
// Latency: five cycles from the pick (RAM read) to the key write; fully pipelined, one pick per
// cycle. Handshakes: rd_req_o / rd_gnt_i (the read port is shared; a pick waits for its grant);
// the RAM word arrives the cycle after the grant.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_key #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type ptr_word_t = logic,  // pointer RAM word
  parameter int unsigned KeyWidth = 16,  // EDF key bits
  parameter int unsigned KeyUnitLog2 = 8,  // core cycles per key unit, log2
  parameter int unsigned NeedLate = 3008,  // groups a closed gate waits for
  parameter int unsigned DecimWidth = 6,  // decimation factor bits
  localparam int unsigned NumLocal = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned NumBands = Cfg.num_bands,
  localparam int unsigned LocalIdxWidth = $clog2(NumLocal)
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Bands (registered in acg_sched)
  input acg_pkg::sample_idx_t [NumBands-1:0] band_wr_idx_i,  // write index
  input logic [NumBands-1:0] band_start_i,  // start seen
  input logic [NumBands-1:0][DecimWidth-1:0] band_decim_i,  // decimation D
  // Channels
  input logic [NumLocal-1:0] rekey_i,  // key requested
  input logic [NumLocal-1:0] keying_i,  // in the pipeline
  input logic [NumLocal-1:0] gate_closed_i,  // loop gate closed
  input logic [NumLocal-1:0] band_i,  // band of the channel
  input logic [NumLocal-1:0] key_valid_i,  // key valid
  input logic [NumLocal-1:0][KeyWidth-1:0] key_i,  // current keys
  // Pointer RAM read port (shared)
  output logic rd_req_o,  // a pick is waiting
  output logic [LocalIdxWidth-1:0] rd_idx_o,  // its channel
  input logic rd_gnt_i,  // read this cycle
  input ptr_word_t rd_data_i,  // word, next cycle
  // Keys
  output logic [KeyWidth-1:0] now_key_o,  // present time
  output logic [NumLocal-1:0] pick_hit_o,  // keying starts
  output logic [NumLocal-1:0] key_wr_hit_o,  // key written
  output logic [KeyWidth-1:0] key_wr_o,  // its value
  output logic [NumLocal-1:0] sweep_hit_o,  // key aged
  output logic [KeyWidth-1:0] sweep_key_o  // its new value
);

  import acg_pkg::*;

  localparam int unsigned LogL = $clog2(Cfg.lane_samples);
  localparam int unsigned NowWidth = KeyUnitLog2 + KeyWidth;
  localparam int unsigned PeriodFracBits = 10;  // samples per measurement, log2
  localparam int unsigned PeriodWidth = 19;  // core cycles per 2^PeriodFracBits samples
  localparam int unsigned DistWidth = 17;  // samples until the wait is over, clamped
  localparam int unsigned ProdWidth = DistWidth + PeriodWidth;
  localparam int unsigned ProdShift = PeriodFracBits + KeyUnitLog2;
  localparam int unsigned KeyAheadMax = 1 << (KeyWidth - 2);
  localparam int unsigned KeyAgeMax = 1 << (KeyWidth - 3);
  localparam int unsigned NeedWidth = SlotGroupsWidth;
  // Five core cycles per port sample: the specification's sample and core clocks.
  localparam int unsigned CyclesPerPortSample = 5;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [PeriodWidth-1:0] period_t;
  typedef logic [DistWidth-1:0] dist_t;
  typedef logic [LocalIdxWidth-1:0] local_idx_t;

  // ---------------------------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------------------------
  logic [NowWidth-1:0] now_q;
  key_t                now_key;

  `ACG_FF(now_q, now_q + 1'b1, '0, clk_i, rst_ni)

  assign now_key   = now_q[NowWidth-1-:KeyWidth];
  assign now_key_o = now_key;

  // ---------------------------------------------------------------------------------------------
  // Band sample periods
  // ---------------------------------------------------------------------------------------------
  period_t [NumBands-1:0] band_period;

  for (genvar band = 0; band < NumBands; band++) begin : gen_period
    period_t count_d;
    period_t count_q;
    period_t period_q;
    logic    period_load;
    logic    mark_bit_q;
    logic    crossed;  // the write index crossed a multiple of 2^PeriodFracBits samples
    logic    seen_d;  // a crossing of this run was seen: the next one measures
    logic    seen_q;
    logic    measured_d;
    logic    measured_q;
    period_t nominal;

    assign crossed = band_wr_idx_i[band][PeriodFracBits] != mark_bit_q;

    always_comb begin : measure
      count_d     = (&count_q) ? count_q : count_q + 1'b1;
      seen_d      = seen_q;
      measured_d  = measured_q;
      period_load = 1'b0;
      if (crossed) begin
        count_d     = '0;
        seen_d      = 1'b1;
        period_load = seen_q;
        measured_d  = measured_q || seen_q;
      end
      if (band_start_i[band]) begin
        count_d    = '0;
        seen_d     = 1'b0;
        measured_d = 1'b0;
      end
      nominal = period_t'(32'(band_decim_i[band]) * CyclesPerPortSample * (1 << PeriodFracBits));
    end

    `ACG_FF(count_q, count_d, '0, clk_i, rst_ni)
    `ACG_FF(mark_bit_q, band_wr_idx_i[band][PeriodFracBits], 1'b0, clk_i, rst_ni)
    `ACG_FF(seen_q, seen_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(measured_q, measured_d, 1'b0, clk_i, rst_ni)
    `ACG_FFLNR(period_q, count_q, period_load, clk_i)

    assign band_period[band] = measured_q ? period_q : nominal;
  end

  // ---------------------------------------------------------------------------------------------
  // Pick: the lowest-index channel that wants a key and is not in the pipeline
  // ---------------------------------------------------------------------------------------------
  logic       [NumLocal-1:0] cand;
  local_idx_t                pick_idx;

  always_comb begin : pick
    cand     = rekey_i & ~keying_i;
    pick_idx = '0;
    for (int unsigned k = NumLocal; k > 0; k--) begin
      if (cand[k-1]) begin
        pick_idx = local_idx_t'(k - 1);
      end
    end
  end

  always_comb begin : pick_hit
    pick_hit_o           = '0;
    pick_hit_o[pick_idx] = rd_gnt_i && (|cand);
  end

  assign rd_req_o = |cand;
  assign rd_idx_o = pick_idx;

  // ---------------------------------------------------------------------------------------------
  // Key pipeline: K1 ready index, K2 distance, K3 product, K4 key
  // ---------------------------------------------------------------------------------------------
  logic                        k1_valid_q;
  local_idx_t                  k1_idx_q;
  logic                        k2_valid_q;
  local_idx_t                  k2_idx_q;
  logic                        k2_band_q;
  sample_idx_t                 k2_ready_q;
  sample_idx_t                 k1_ready;
  logic                        k3_valid_q;
  local_idx_t                  k3_idx_q;
  logic                        k3_band_q;
  dist_t                       k3_dist_q;
  dist_t                       k2_dist;
  logic                        k4_valid_q;
  local_idx_t                  k4_idx_q;
  logic                        k4_ahead_q;  // the wait is not over
  logic        [ProdWidth-1:0] k4_prod_q;
  logic        [ProdWidth-1:0] k3_prod;
  key_t                        k4_units;
  logic        [NeedWidth-1:0] need_eff;

  logic                        unused_rd_data;

  // Of the RAM word only the read index and the need matter here.
  assign unused_rd_data = ^{rd_data_i.ep_acc, rd_data_i.ep_len, rd_data_i.bnd_seen,
                            rd_data_i.len_known, k4_prod_q[ProdShift-1:0]};

  `ACG_FF(k1_valid_q, rd_gnt_i && (|cand), 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(k1_idx_q, pick_idx, rd_gnt_i, clk_i)

  // A closed gate waits for the urgency threshold instead of the epoch end.
  always_comb begin : ready_index
    need_eff = gate_closed_i[k1_idx_q] ? NeedWidth'(NeedLate) : rd_data_i.need;
    k1_ready = rd_data_i.next_idx + (sample_idx_t'(need_eff) << LogL);
  end

  `ACG_FF(k2_valid_q, k1_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(k2_idx_q, k1_idx_q, k1_valid_q, clk_i)
  `ACG_FFLNR(k2_band_q, band_i[k1_idx_q], k1_valid_q, clk_i)
  `ACG_FFLNR(k2_ready_q, k1_ready, k1_valid_q, clk_i)

  always_comb begin : distance
    sample_idx_t diff;
    diff = k2_ready_q - band_wr_idx_i[(NumBands>1)?k2_band_q : 1'b0];
    if (diff[SampleIdxWidth-1]) begin
      k2_dist = '0;
    end else if (|diff[SampleIdxWidth-2:DistWidth]) begin
      k2_dist = '1;
    end else begin
      k2_dist = diff[DistWidth-1:0];
    end
  end

  `ACG_FF(k3_valid_q, k2_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(k3_idx_q, k2_idx_q, k2_valid_q, clk_i)
  `ACG_FFLNR(k3_band_q, k2_band_q, k2_valid_q, clk_i)
  `ACG_FFLNR(k3_dist_q, k2_dist, k2_valid_q, clk_i)

  assign k3_prod = ProdWidth'(k3_dist_q) * ProdWidth'(band_period[(NumBands>1)?k3_band_q : 1'b0]);

  `ACG_FF(k4_valid_q, k3_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(k4_idx_q, k3_idx_q, k3_valid_q, clk_i)
  `ACG_FFLNR(k4_ahead_q, k3_dist_q != '0, k3_valid_q, clk_i)
  `ACG_FFLNR(k4_prod_q, k3_prod, k3_valid_q, clk_i)

  always_comb begin : key_value
    logic [ProdWidth-ProdShift-1:0] raw_units;
    raw_units = k4_prod_q[ProdWidth-1:ProdShift];
    if (raw_units > (ProdWidth - ProdShift)'(KeyAheadMax)) begin
      k4_units = key_t'(KeyAheadMax);
    end else if (k4_ahead_q && (raw_units == '0)) begin
      k4_units = key_t'(1);
    end else begin
      k4_units = key_t'(raw_units);
    end
    key_wr_o               = now_key + k4_units;
    key_wr_hit_o           = '0;
    key_wr_hit_o[k4_idx_q] = k4_valid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Ageing sweep
  // ---------------------------------------------------------------------------------------------
  local_idx_t sweep_idx_q;
  key_t       sweep_lag;
  logic       sweep_aged;

  `ACG_FF(sweep_idx_q, sweep_idx_q + 1'b1, '0, clk_i, rst_ni)

  always_comb begin : sweep
    sweep_lag = now_key - key_i[sweep_idx_q];
    sweep_aged = key_valid_i[sweep_idx_q] && !sweep_lag[KeyWidth-1]
              && (sweep_lag > key_t'(KeyAgeMax));
    sweep_key_o = now_key - key_t'(KeyAgeMax);
    sweep_hit_o = '0;
    // A key written by the pipeline in this cycle is fresh: the sweep waits for its next turn.
    sweep_hit_o[sweep_idx_q] = sweep_aged && !k4_valid_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_key_width, KeyWidth >= 8)
  `ACG_ASSERT_INIT(check_need_late, NeedLate < (1 << NeedWidth))
  `ACG_ASSERT_INIT(check_local, (NumLocal >= 2) && ((NumLocal & (NumLocal - 1)) == 0))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(pick_onehot, $onehot0(pick_hit_o), clk_i, rst_ni)
  `ACG_ASSERT(pick_wanted, rd_gnt_i |-> rd_req_o, clk_i, rst_ni)
  // A new key lies at most KeyAheadMax ahead: no valid key leaves half the modular range.
  `ACG_ASSERT(key_ahead_bound, k4_valid_q |-> (key_wr_o - now_key) <= key_t'(KeyAheadMax), clk_i,
              rst_ni)
`endif

endmodule
