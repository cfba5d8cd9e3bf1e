// Lock unit, energy-search bit synchronization (doc/units/lock.rst, "Bit synchronization by
// energy search"): bin update, round maximum and the stable-edge decision, with the search RAM.
//
// Function: at t = 0 the search word is read for the symbol timing of acg_lock_front (sync and
// edge, valid t = 1..4); the bin of the epoch is read from the history RAM at t = 8, updated at
// t = 9..10 and written (lane 1) at t = 11; the search word is read again at t = 10, the round
// maximum formed at t = 11..12, the decision at t = 13..15 and the word written at t = 16.
// Latency: fixed; sync' and edge' at t = 16..19.
// Handshakes: none. A register command reads the search word only while the pipeline is empty.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_lock_srch #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned ChanWidth = $clog2(NC),
  localparam int unsigned HistWords = NC * acg_lock_pkg::LenMax,
  localparam int unsigned HistAddrWidth = $clog2(HistWords),
  localparam int unsigned NumOffsets = acg_lock_pkg::NumOffsets
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset
  // Schedule
  input logic [NumOffsets-1:0] vld_i,  // an epoch at offset t
  input logic [ChanWidth-1:0] intake_chan_i,  // channel at t = 0
  input logic [ChanWidth-1:0] chan_t10_i,  // channel, t = 9..12
  input logic [ChanWidth-1:0] chan_t16_i,  // channel, t = 13..16
  input acg_lock_pkg::lock_glob_t glob_i,  // global parameters
  // From acg_lock_front (valid t = 3..6)
  input logic rst_i,
  input logic en_i,
  input logic [HistAddrWidth-1:0] haddr_i,
  input logic srch_on_i,
  input logic first_round_i,
  input logic round_start_i,
  input logic round_end_i,
  input logic [4:0] bin_idx_i,
  input logic sync_b_i,
  input logic [4:0] edge_b_i,
  // From acg_lock_cn0: NBP (valid t = 9..12)
  input logic [acg_lock_pkg::NbpWidth-1:0] nbp_i,
  // Search word at t = 0 for the symbol timing (valid t = 1..4)
  output logic sr_sync_o,
  output logic [4:0] sr_edge_o,
  // History RAM, bin lane
  output logic hist_rd_o,  // t = 8
  output logic [HistAddrWidth-1:0] hist_rd_addr_o,
  input acg_lock_pkg::lock_hist_t hist_rd_data_i,  // t = 9..12
  output logic hist_wr_o,  // t = 11, lane 1
  output logic [HistAddrWidth-1:0] hist_wr_addr_o,
  output acg_lock_pkg::lock_hist_t hist_wr_data_o,
  // Result (valid t = 16..19)
  output logic sync_o,
  // Register command read (pipeline empty)
  input logic cmd_rd_i,
  input logic [ChanWidth-1:0] cmd_chan_i,
  output acg_lock_pkg::lock_sr_t cmd_sr_o  // next cycle
);

  import acg_lock_pkg::*;

  localparam int unsigned T0 = 0;
  localparam int unsigned T6 = 6;
  localparam int unsigned T8 = 8;
  localparam int unsigned T9 = 9;
  localparam int unsigned T10 = 10;
  localparam int unsigned T11 = 11;
  localparam int unsigned T12 = 12;
  localparam int unsigned T13 = 13;
  localparam int unsigned T14 = 14;
  localparam int unsigned T15 = 15;
  localparam int unsigned T16 = 16;
  localparam logic [StabWidth-1:0] StabMax = '1;

  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [HistAddrWidth-1:0] haddr_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [BinWidth-1:0] bin_t;
  typedef logic [StabWidth-1:0] stab_t;

  // ---------------------------------------------------------------------------------------------
  // Search RAM: read at t = 0 and t = 10, written at t = 16
  // ---------------------------------------------------------------------------------------------
  logic     sr_rd;
  chan_t    sr_rd_addr;
  lock_sr_t sr_rd_data;
  logic     sr_wr;
  lock_sr_t sr_wr_data;

  always_comb begin : sr_read_port
    sr_rd      = vld_i[T0] || vld_i[T10] || cmd_rd_i;
    sr_rd_addr = intake_chan_i;
    if (vld_i[T10]) begin
      sr_rd_addr = chan_t10_i;
    end else if (cmd_rd_i) begin
      sr_rd_addr = cmd_chan_i;
    end
  end

  acg_ram_2p #(
    .Words    (NC),
    .DataWidth($bits(lock_sr_t))
  ) u_sr_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_req_i (sr_rd),
    .rd_addr_i(sr_rd_addr),
    .rd_data_o(sr_rd_data),
    .wr_req_i (sr_wr),
    .wr_addr_i(chan_t16_i),
    .wr_data_i(sr_wr_data),
    .wr_mask_i(1'b1)
  );

  assign sr_sync_o = sr_rd_data.sync;
  assign sr_edge_o = sr_rd_data.edge_bin;
  assign cmd_sr_o  = sr_rd_data;

  // ---------------------------------------------------------------------------------------------
  // Copies of the epoch's control flags (t = 6: valid 7..10; t = 10: 11..14; t = 14: 15..18)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic   rst;
    logic   en;
    haddr_t haddr;
    logic   srch_on;
    logic   first_round;
    logic   round_start;
    logic   round_end;
    len_t   bin_idx;
    logic   sync_b;
    len_t   edge_b;
  } flags_t;

  flags_t flags_in;
  flags_t flags6_q;
  flags_t flags10_q;
  flags_t flags14_q;

  always_comb begin : flags_input
    flags_in.rst         = rst_i;
    flags_in.en          = en_i;
    flags_in.haddr       = haddr_i;
    flags_in.srch_on     = srch_on_i;
    flags_in.first_round = first_round_i;
    flags_in.round_start = round_start_i;
    flags_in.round_end   = round_end_i;
    flags_in.bin_idx     = bin_idx_i;
    flags_in.sync_b      = sync_b_i;
    flags_in.edge_b      = edge_b_i;
  end

  `ACG_FFLNR(flags6_q, flags_in, vld_i[T6], clk_i)
  `ACG_FFLNR(flags10_q, flags6_q, vld_i[T10], clk_i)
  `ACG_FFLNR(flags14_q, flags10_q, vld_i[T14], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 8..11: bin read, update and write
  // ---------------------------------------------------------------------------------------------
  bin_t                     e_val;
  logic signed [BinWidth:0] db9_d;
  logic signed [BinWidth:0] db9_q;
  bin_t                     b10_d;
  bin_t                     b10_q;

  assign hist_rd_o      = vld_i[T8];
  assign hist_rd_addr_o = flags6_q.haddr;

  always_comb begin : bin_update
    e_val = bin_t'(nbp_i >> BinShift);
    db9_d = $signed({1'b0, e_val}) - $signed({1'b0, hist_rd_data_i.bin});
    b10_d = flags6_q.first_round ? e_val : hist_rd_data_i.bin + bin_t'(db9_q >>> glob_i.bin_shift);
  end

  `ACG_FFLNR(db9_q, db9_d, vld_i[T9], clk_i)
  `ACG_FFLNR(b10_q, b10_d, vld_i[T10], clk_i)

  always_comb begin : hist_write_port
    hist_wr_o          = vld_i[T11] && flags10_q.en && flags10_q.srch_on;
    hist_wr_addr_o     = flags10_q.haddr;
    hist_wr_data_o     = '0;
    hist_wr_data_o.bin = b10_q;
  end

  // ---------------------------------------------------------------------------------------------
  // t = 11..12: round maximum
  // ---------------------------------------------------------------------------------------------
  lock_sr_t sr_b;
  logic     cmpb11_q;
  logic     cmps11_q;
  bin_t     best12_d;
  bin_t     best12_q;
  bin_t     second12_d;
  bin_t     second12_q;
  len_t     bidx12_d;
  len_t     bidx12_q;

  // Stored word or restart values (valid t = 11..12: the next read of the word, at t = 0 of the
  // epoch taken three frames later, replaces it at t = 13).
  len_t     cand12_q;
  stab_t    stab12_q;

  always_comb begin : search_before
    sr_b = flags10_q.rst ? '0 : sr_rd_data;
  end

  `ACG_FFLNR(cmpb11_q, b10_q > sr_b.best, vld_i[T11], clk_i)
  `ACG_FFLNR(cmps11_q, b10_q > sr_b.second, vld_i[T11], clk_i)

  always_comb begin : round_maximum
    best12_d   = sr_b.best;
    second12_d = sr_b.second;
    bidx12_d   = sr_b.bidx;
    if (flags10_q.srch_on) begin
      if (flags10_q.round_start) begin
        best12_d   = b10_q;
        second12_d = '0;
        bidx12_d   = '0;
      end else if (cmpb11_q) begin
        best12_d   = b10_q;
        second12_d = sr_b.best;
        bidx12_d   = flags10_q.bin_idx;
      end else if (cmps11_q) begin
        second12_d = b10_q;
      end
    end
  end

  `ACG_FFLNR(best12_q, best12_d, vld_i[T12], clk_i)
  `ACG_FFLNR(second12_q, second12_d, vld_i[T12], clk_i)
  `ACG_FFLNR(bidx12_q, bidx12_d, vld_i[T12], clk_i)
  `ACG_FFLNR(cand12_q, sr_b.cand, vld_i[T12], clk_i)
  `ACG_FFLNR(stab12_q, sr_b.stab, vld_i[T12], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 13..15: vote, stability count, sync and edge
  // ---------------------------------------------------------------------------------------------
  bin_t  dm13_q;
  bin_t  thr13_q;
  logic  bpos13_q;
  logic  same13_q;
  stab_t sinc13_q;
  stab_t stab13_q;
  len_t  cand13_q;
  logic  vote14_q;
  logic  geinc14_q;
  logic  geone;
  stab_t nconf_min;
  stab_t stab15_d;
  stab_t stab15_q;
  len_t  cand15_d;
  len_t  cand15_q;
  logic  sync15_d;
  logic  sync15_q;
  len_t  edge15_d;
  len_t  edge15_q;
  logic  setsync;
  logic  decide;

  `ACG_FFLNR(dm13_q, best12_q - second12_q, vld_i[T13], clk_i)
  `ACG_FFLNR(thr13_q, best12_q >> glob_i.margin_shift, vld_i[T13], clk_i)
  `ACG_FFLNR(bpos13_q, best12_q != '0, vld_i[T13], clk_i)
  `ACG_FFLNR(same13_q, bidx12_q == cand12_q, vld_i[T13], clk_i)
  `ACG_FFLNR(sinc13_q, (stab12_q == StabMax) ? stab12_q : stab12_q + stab_t'(1), vld_i[T13], clk_i)
  `ACG_FFLNR(stab13_q, stab12_q, vld_i[T13], clk_i)
  `ACG_FFLNR(cand13_q, cand12_q, vld_i[T13], clk_i)

  assign nconf_min = (glob_i.nconf == '0) ? stab_t'(1) : glob_i.nconf;
  assign geone     = (nconf_min == stab_t'(1));

  `ACG_FFLNR(vote14_q, bpos13_q && (dm13_q >= thr13_q), vld_i[T14], clk_i)
  `ACG_FFLNR(geinc14_q, sinc13_q >= nconf_min, vld_i[T14], clk_i)

  always_comb begin : decision
    decide   = flags14_q.srch_on && flags14_q.round_end;
    stab15_d = stab13_q;
    cand15_d = cand13_q;
    setsync  = 1'b0;
    if (decide) begin
      if (!vote14_q) begin
        stab15_d = '0;
      end else if (same13_q) begin
        stab15_d = sinc13_q;
        setsync  = geinc14_q;
      end else begin
        stab15_d = stab_t'(1);
        cand15_d = bidx12_q;
        setsync  = geone;
      end
    end
    sync15_d = flags14_q.sync_b || setsync;
    edge15_d = setsync ? cand15_d : flags14_q.edge_b;
  end

  `ACG_FFLNR(stab15_q, stab15_d, vld_i[T15], clk_i)
  `ACG_FFLNR(cand15_q, cand15_d, vld_i[T15], clk_i)
  `ACG_FFLNR(sync15_q, sync15_d, vld_i[T15], clk_i)
  `ACG_FFLNR(edge15_q, edge15_d, vld_i[T15], clk_i)

  // ---------------------------------------------------------------------------------------------
  // t = 16: search word written (bins updated or restart)
  // ---------------------------------------------------------------------------------------------
  always_comb begin : sr_write_port
    sr_wr               = vld_i[T16] && flags14_q.en && (flags14_q.srch_on || flags14_q.rst);
    sr_wr_data.sync     = sync15_q;
    sr_wr_data.edge_bin = edge15_q;
    sr_wr_data.cand     = cand15_q;
    sr_wr_data.stab     = stab15_q;
    sr_wr_data.best     = best12_q;
    sr_wr_data.second   = second12_q;
    sr_wr_data.bidx     = bidx12_q;
  end

  assign sync_o = sync15_q;

  // Bits this module does not read: other modules' global parameters, the history lane, flags
  // not needed after t = 14 and the stored sync and edge (read at t = 0 instead).
  logic unused_bits;

  assign unused_bits = ^{glob_i, hist_rd_data_i.hi, hist_rd_data_i.hq, flags14_q, sr_b};

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_offsets, NumOffsets > T16)

`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(sr_read_one_user, $onehot0({vld_i[T0], vld_i[T10], cmd_rd_i}), clk_i, rst_ni)
  `ACG_ASSERT(bin_index_range,
              (vld_i[T11] && flags10_q.srch_on) |-> (flags10_q.bin_idx < len_t'(LenMax)), clk_i,
              rst_ni)
  `ACG_ASSERT(write_known, sr_wr |-> !$isunknown({chan_t16_i, sr_wr_data}), clk_i, rst_ni)
`endif

endmodule
