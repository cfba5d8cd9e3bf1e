// EDF selection of one lane's scheduler: the channel with the earliest key.
//
// Function: one registered minimum tree per band over the channels that take part (pick_i)
// and read that band, on 16-bit modular keys (acg_sched_min_tree); with two bands a last
// registered stage takes the earlier of the two band winners, the lower local index on equal
// keys. Keys of both bands are times in the same unit, so no weighting is left here.
// Latency: the tree's stages (ceil(log2(NumLocal) / TreeLevelsPerStage)) plus one with two
// bands; a new decision every cycle.
// Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sched_pick #(
  parameter  acg_pkg::acg_cfg_t Cfg                = acg_pkg::AcgCfgDefault,
  parameter  int unsigned       KeyWidth           = 16,
  parameter  int unsigned       TreeLevelsPerStage = 2,
  localparam int unsigned       NumLocal           = Cfg.num_channels / Cfg.num_lanes,
  localparam int unsigned       NumBands           = Cfg.num_bands,
  localparam int unsigned       LocalIdxWidth      = $clog2(NumLocal)
) (
  input  logic                                   clk_i,        // core clock
  input  logic                                   rst_ni,       // core reset
  // Channels
  input  logic [     NumLocal-1:0]               pick_i,       // takes part
  input  logic [     NumLocal-1:0]               band_i,       // band read
  input  logic [     NumLocal-1:0][KeyWidth-1:0] key_i,        // EDF key
  // Decision, Latency cycles later
  output logic                                   win_valid_o,  // some channel took part
  output logic [LocalIdxWidth-1:0]               win_idx_o,    // the earliest
  output logic [     KeyWidth-1:0]               win_key_o     // its key
);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [LocalIdxWidth-1:0] local_idx_t;

  logic       [NumBands-1:0] band_valid;
  local_idx_t [NumBands-1:0] band_idx;
  key_t       [NumBands-1:0] band_key;

  for (genvar band = 0; band < NumBands; band++) begin : gen_tree
    logic [NumLocal-1:0] entry_valid;

    if (NumBands > 1) begin : gen_band_mask
      assign entry_valid = pick_i & ((band == 0) ? ~band_i : band_i);
    end else begin : gen_all
      logic unused_band;

      assign unused_band = ^band_i;
      assign entry_valid = pick_i;
    end

    acg_sched_min_tree #(
      .N             (NumLocal),
      .KeyWidth      (KeyWidth),
      .LevelsPerStage(TreeLevelsPerStage)
    ) u_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(entry_valid),
      .key_i  (key_i),
      .valid_o(band_valid[band]),
      .idx_o  (band_idx[band]),
      .key_o  (band_key[band])
    );
  end

  if (NumBands > 1) begin : gen_combine
    logic       take_high;  // band 1's winner comes first
    logic       valid_q;
    local_idx_t idx_q;
    key_t       key_q;
    key_t       diff;

    // Band 1's winner goes first when its key is strictly earlier, or equal with a lower index.
    always_comb begin : combine
      diff = band_key[1] - band_key[0];
      take_high = band_valid[1]
               && (!band_valid[0] || diff[KeyWidth-1]
                   || ((diff == '0) && (band_idx[1] < band_idx[0])));
    end

    `ACG_FF(valid_q, |band_valid, 1'b0, clk_i, rst_ni)
    `ACG_FFLNR(idx_q, take_high ? band_idx[1] : band_idx[0], |band_valid, clk_i)
    `ACG_FFLNR(key_q, take_high ? band_key[1] : band_key[0], |band_valid, clk_i)

    assign win_valid_o = valid_q;
    assign win_idx_o   = idx_q;
    assign win_key_o   = key_q;
  end else begin : gen_single
    assign win_valid_o = band_valid[0];
    assign win_idx_o   = band_idx[0];
    assign win_key_o   = band_key[0];
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_bands, NumBands inside {1, 2})

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(pick_known, !$isunknown(pick_i), clk_i, rst_ni)
  `ACG_ASSERT(win_valid_known, !$isunknown(win_valid_o), clk_i, rst_ni)
`endif

endmodule
