// Sample buffer of one band: a circular RAM of sbuf_words sample words, its writer and its read
// ports (num_lanes lane ports, then the acquisition and the snapshot port).
// Memory: two one-port RAM banks (acg_ram_1p, no write mask) of 32-sample rows; row r = word
// index / 4 lives in bank r mod 2. Access rule of the one-port macros: one access per bank and
// cycle (asserted). The writer stages the words of the current row in a row register and writes
// the whole row with each word: a word taken in cycle c enters its lane of the row register and
// the row is written in cycle c + 1 whatever the slot (the writer has priority); the lanes past
// the new word hold stale words, which the write index marks as not written. Readers share the rest by a fixed four-cycle slot schedule
// (doc/units/sbuf.rst): lane l may read bank 0 in phase l and bank 1 in phase 1 - l, the
// acquisition and snapshot ports bank 1 in phase 2 and bank 0 in phase 3 of alternate periods;
// a slot whose bank the writer takes that cycle is lost and the reader reads at its next one.
// Write: word j goes to word address j mod sbuf_words; wr_sos_i and a band start restart the
// stream at address 0. At most one word per cycle, never back-pressured. status_o.wr_idx counts
// the samples in the RAM: updated at the edge that writes the word (visible two cycles after
// wr_valid_i), back to 0 at each band start, kept while the band is stopped. The overrun limit
// changes at the same edge, so a read in any cycle is checked against exactly the RAM contents.
// Words arriving while the band is not running are ignored. Read ports: valid/ready per
// acg_sbuf_rd.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_sbuf #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type sbuf_word_t = logic,
  parameter type sbuf_rd_req_t = logic,
  parameter type sbuf_rd_rsp_t = logic,
  parameter type band_status_t = logic,
  localparam int unsigned NumReadPorts = Cfg.num_lanes + 2
) (
  input  logic                            clk_i,           // core clock
  input  logic                            rst_ni,          // core reset
  // Band control
  input  logic                            band_run_i,      // band running
  // Write port (band writer of the front end)
  input  logic                            wr_valid_i,      // write one word
  input  logic                            wr_sos_i,        // first word of the stream
  input  sbuf_word_t                      wr_word_i,       // eight samples
  // Write pointer broadcast
  output band_status_t                    status_o,        // running and wr_idx
  // Read ports: lanes 0 .. num_lanes-1, acquisition, snapshot
  input  logic         [NumReadPorts-1:0] rd_req_valid_i,  // burst request
  output logic         [NumReadPorts-1:0] rd_req_ready_o,
  input  sbuf_rd_req_t [NumReadPorts-1:0] rd_req_i,
  output logic         [NumReadPorts-1:0] rd_rsp_valid_o,  // one group
  input  logic         [NumReadPorts-1:0] rd_rsp_ready_i,
  output sbuf_rd_rsp_t [NumReadPorts-1:0] rd_rsp_o,
  input  logic         [NumReadPorts-1:0] rd_abort_i       // end the current burst
);

  localparam int unsigned NumLanes = Cfg.num_lanes;
  localparam int unsigned PortAcq = NumLanes;
  localparam int unsigned PortSnap = NumLanes + 1;
  localparam int unsigned WordBits = acg_pkg::SbufWordSamples * 2 * Cfg.sbuf_comp_bits;
  localparam int unsigned RowWords = 4;
  localparam int unsigned RowBits = RowWords * WordBits;
  localparam int unsigned BankRows = Cfg.sbuf_words / (2 * RowWords);
  localparam int unsigned BankAddrWidth = $clog2(BankRows);
  localparam int unsigned WordAddrWidth = $clog2(Cfg.sbuf_words);
  localparam int unsigned IdxWidth = acg_pkg::SampleIdxWidth;
  // Samples a reader may trail the writer by: the buffer less the guard.
  localparam int unsigned OverrunDepth = 8 * Cfg.sbuf_words - acg_pkg::SbufGuardSamples;
  localparam int unsigned LaneWidth = $clog2(RowWords);

  typedef acg_pkg::sample_idx_t sample_idx_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [RowWords-1:0] word_mask_t;
  typedef logic [RowBits-1:0] row_t;

  // Overrun limit at a band start: 0 - OverrunDepth.
  localparam sample_idx_t LoStart = sample_idx_t'(0) - sample_idx_t'(OverrunDepth);

  // Slot schedule
  logic        [             2:0] slot_q;  // {period parity, phase}
  logic        [             2:0] slot_d;
  logic        [             1:0] phase;
  logic                           parity;
  logic        [NumReadPorts-1:0] port_slot_own;  // the schedule gives port p a bank
  logic        [NumReadPorts-1:0] port_slot_valid;
  logic        [NumReadPorts-1:0] port_slot_bank;
  // Write path
  logic                           run_q;
  logic                           run_rise;
  logic                           wr_take;  // a word is taken
  word_addr_t                     in_addr;  // its address
  word_addr_t                     wr_next_d;
  word_addr_t                     wr_next_q;  // address of the next word
  logic                           wr_fire_d;
  logic                           wr_fire_q;  // the taken word is written this cycle
  word_addr_t                     wr_addr_q;
  logic                           wr_sos_q;
  sbuf_word_t  [    RowWords-1:0] wr_row_q;  // words of the current row, staged
  logic                           wr_bank;  // bank the writer takes this cycle
  sample_idx_t                    wr_idx_d;
  sample_idx_t                    wr_idx_q;
  sample_idx_t                    lo_idx_d;
  sample_idx_t                    lo_idx_q;  // wr_idx - OverrunDepth, modulo 2^48
  logic                           lo_valid;
  // RAM banks
  logic        [             1:0] bank_req;
  logic        [             1:0] bank_we;
  bank_addr_t  [             1:0] bank_addr;
  word_mask_t                     stage_load;  // row-register lane of the word taken
  row_t        [             1:0] bank_rdata;
  // Read engines
  logic        [NumReadPorts-1:0] port_ram_req;
  bank_addr_t  [NumReadPorts-1:0] port_ram_addr;

  // -------------------------------------------------------------------------------------------
  // Slot schedule: a free-running 3-bit counter, phase = [1:0], period parity = [2]
  // -------------------------------------------------------------------------------------------
  assign slot_d = slot_q + 3'd1;
  `ACG_FF(slot_q, slot_d, '0, clk_i, rst_ni)

  always_comb begin : slot_owners
    phase          = slot_q[1:0];
    parity         = slot_q[2];
    port_slot_own  = '0;
    port_slot_bank = '0;
    // Lane l: bank 0 in phase l, bank 1 in phase 1 - l.
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (32'(phase) == l) begin
        port_slot_own[l]  = 1'b1;
        port_slot_bank[l] = 1'b0;
      end else if (32'(phase) == 1 - l) begin
        port_slot_own[l]  = 1'b1;
        port_slot_bank[l] = 1'b1;
      end
    end
    // Acquisition in even periods, snapshot in odd ones: bank 1 in phase 2, bank 0 in phase 3.
    if (phase[1]) begin
      port_slot_own[parity?PortSnap : PortAcq]  = 1'b1;
      port_slot_bank[parity?PortSnap : PortAcq] = !phase[0];
    end
    // The writer takes its bank first.
    for (int unsigned p = 0; p < NumReadPorts; p++) begin
      port_slot_valid[p] = port_slot_own[p] && !(wr_fire_q && (port_slot_bank[p] == wr_bank));
    end
  end

  // -------------------------------------------------------------------------------------------
  // Write path: one word register, written in the cycle after the word is taken
  // -------------------------------------------------------------------------------------------
  `ACG_FF(run_q, band_run_i, 1'b0, clk_i, rst_ni)

  always_comb begin : write_accept
    run_rise  = band_run_i && !run_q;
    wr_take   = wr_valid_i && band_run_i;
    in_addr   = (run_rise || wr_sos_i) ? word_addr_t'(0) : wr_next_q;
    wr_fire_d = wr_take;
    wr_next_d = wr_next_q;
    if (wr_take) begin
      wr_next_d = in_addr + word_addr_t'(1);
    end else if (run_rise) begin
      wr_next_d = '0;
    end
    wr_bank = wr_addr_q[LaneWidth];
  end

  // Write index and overrun limit change at the write edge, together: the limit is the write
  // index less OverrunDepth, negative (top bit set, wr_idx < 2^47) until the buffer has filled.
  always_comb begin : write_index
    wr_idx_d = wr_idx_q;
    lo_idx_d = lo_idx_q;
    if (run_rise) begin
      wr_idx_d = '0;
      lo_idx_d = LoStart;
    end else if (wr_fire_q) begin
      if (wr_sos_q) begin
        wr_idx_d = sample_idx_t'(acg_pkg::SbufWordSamples);
        lo_idx_d = LoStart + sample_idx_t'(acg_pkg::SbufWordSamples);
      end else begin
        wr_idx_d = wr_idx_q + sample_idx_t'(acg_pkg::SbufWordSamples);
        lo_idx_d = lo_idx_q + sample_idx_t'(acg_pkg::SbufWordSamples);
      end
    end
    lo_valid = !lo_idx_q[IdxWidth-1];
  end

  `ACG_FF(wr_next_q, wr_next_d, '0, clk_i, rst_ni)
  `ACG_FF(wr_fire_q, wr_fire_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(wr_addr_q, in_addr, wr_take, clk_i)
  `ACG_FFLNR(wr_sos_q, wr_sos_i, wr_take, clk_i)

  // Row register: the word taken enters the lane of its address; the other lanes keep the
  // earlier words of the row (or stale words beyond the write index).
  always_comb begin : stage_lanes
    for (int unsigned w = 0; w < RowWords; w++) begin
      stage_load[w] = wr_take && (32'(in_addr[LaneWidth-1:0]) == w);
    end
  end

  for (genvar w = 0; w < RowWords; w++) begin : gen_stage
    `ACG_FFLNR(wr_row_q[w], wr_word_i, stage_load[w], clk_i)
  end
  `ACG_FF(wr_idx_q, wr_idx_d, '0, clk_i, rst_ni)
  `ACG_FF(lo_idx_q, lo_idx_d, LoStart, clk_i, rst_ni)

  always_comb begin : status
    status_o         = '0;
    status_o.running = run_q;
    status_o.wr_idx  = wr_idx_q;
  end

  // -------------------------------------------------------------------------------------------
  // RAM banks: each cycle one owner per bank, the writer or the read port of the slot
  // -------------------------------------------------------------------------------------------
  always_comb begin : bank_access
    for (int unsigned k = 0; k < 2; k++) begin
      bank_req[k]  = wr_fire_q && (32'(wr_bank) == k);
      bank_we[k]   = bank_req[k];
      bank_addr[k] = wr_addr_q[WordAddrWidth-1:LaneWidth+1];
      for (int unsigned p = 0; p < NumReadPorts; p++) begin
        if (port_ram_req[p] && (32'(port_slot_bank[p]) == k)) begin
          bank_req[k]  = 1'b1;
          bank_addr[k] = port_ram_addr[p];
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : gen_bank
    // Whole rows, no mask. The read word is taken by the read engine in the cycle after the
    // read, so no copy of it is kept (ReadHold = 0).
    acg_ram_1p #(
      .Words    (BankRows),
      .DataWidth(RowBits),
      .MaskWidth(1),
      .ReadHold (1'b0)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bank_req[k]),
      .we_i   (bank_we[k]),
      .addr_i (bank_addr[k]),
      .wdata_i(wr_row_q),
      .wmask_i(1'b1),
      .rdata_o(bank_rdata[k])
    );
  end

  // -------------------------------------------------------------------------------------------
  // Read engines
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumReadPorts; p++) begin : gen_port
    acg_sbuf_rd #(
      .Cfg          (Cfg),
      .sbuf_rd_req_t(sbuf_rd_req_t),
      .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
      .RowEntries   (4)
    ) u_rd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (rd_req_valid_i[p]),
      .req_ready_o (rd_req_ready_o[p]),
      .req_i       (rd_req_i[p]),
      .rsp_valid_o (rd_rsp_valid_o[p]),
      .rsp_ready_i (rd_rsp_ready_i[p]),
      .rsp_o       (rd_rsp_o[p]),
      .abort_i     (rd_abort_i[p]),
      .slot_valid_i(port_slot_valid[p]),
      .slot_bank_i (port_slot_bank[p]),
      .ram_req_o   (port_ram_req[p]),
      .ram_addr_o  (port_ram_addr[p]),
      .ram_rdata_i (bank_rdata),
      .run_i       (run_q),
      .wr_idx_i    (wr_idx_q),
      .lo_idx_i    (lo_idx_q),
      .lo_valid_i  (lo_valid)
    );
  end

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_word_type, $bits(sbuf_word_t) == WordBits)
  `ACG_ASSERT_INIT(check_status_type, $bits(band_status_t) == 1 + IdxWidth)
  `ACG_ASSERT_INIT(check_depth,
                   (Cfg.sbuf_words >= 8 * RowWords) && (OverrunDepth % (8 * RowWords) == 0))
  `ACG_ASSERT_INIT(check_lanes, NumLanes <= 2)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(write_known, !$isunknown({band_run_i, wr_valid_i}), clk_i, rst_ni)
  `ACG_ASSERT(write_word_known, wr_valid_i |-> !$isunknown({wr_sos_i, wr_word_i}), clk_i, rst_ni)
  // Every word taken is written in the next cycle: the writer is never stalled.
  `ACG_ASSERT(write_next_cycle, wr_take |=> bank_we[wr_bank], clk_i, rst_ni)
  // Staging: one lane loads per word taken, the lane of the word's address, and the row
  // written holds the word taken in the cycle before in that lane.
  `ACG_ASSERT(stage_one_lane, $onehot0(stage_load) && (wr_take == (stage_load != '0)), clk_i,
              rst_ni)
  `ACG_ASSERT(stage_word_written,
              wr_take |=> wr_row_q[wr_addr_q[LaneWidth-1:0]] == $past(wr_word_i), clk_i, rst_ni)
  // Staging count: the lanes of the row register loaded since the row's first word. A word
  // enters lane k only after lanes 0 .. k-1 of its row, so every row written holds the stream's
  // words in the lanes the write index counts as written.
  word_mask_t stage_filled_d;
  word_mask_t stage_filled_q;
  always_comb begin : stage_count
    stage_filled_d = stage_filled_q;
    if (stage_load[0]) begin
      stage_filled_d = word_mask_t'(1);
    end else if (stage_load != '0) begin
      stage_filled_d = stage_filled_q | stage_load;
    end
  end
  `ACG_FF(stage_filled_q, stage_filled_d, '0, clk_i, rst_ni)
  `ACG_ASSERT(
    stage_in_order,
    (stage_load != '0) && !stage_load[0] |-> ((stage_load - 1'b1) & ~stage_filled_q) == '0, clk_i,
    rst_ni)
  // The write index moves by one word at each write, except at a band or stream start.
  `ACG_ASSERT(wr_idx_step, !$past(run_rise) && !$past(wr_fire_q && wr_sos_q) |-> (wr_idx_q == $past
                           (wr_idx_q)) || (wr_idx_q == $past(wr_idx_q)
                           + sample_idx_t'(acg_pkg::SbufWordSamples)), clk_i, rst_ni)
  `ACG_ASSERT(wr_idx_word_aligned, wr_idx_q[2:0] == 3'd0, clk_i, rst_ni)
  `ACG_ASSERT(lo_matches, lo_idx_q + sample_idx_t'(OverrunDepth) == wr_idx_q, clk_i, rst_ni)
  `ACG_ASSERT(lo_valid_matches, lo_valid == (wr_idx_q >= sample_idx_t'(OverrunDepth)), clk_i,
              rst_ni)
  for (genvar k = 0; k < 2; k++) begin : gen_bank_checks
    logic [NumReadPorts:0] bank_users;
    always_comb begin : bank_user_set
      bank_users[NumReadPorts] = wr_fire_q && (32'(wr_bank) == k);
      for (int unsigned p = 0; p < NumReadPorts; p++) begin
        bank_users[p] = port_ram_req[p] && (32'(port_slot_bank[p]) == k);
      end
    end
    // One access per bank and cycle: the one-port rule of the RAM macros.
    `ACG_ASSERT(bank_one_user, $onehot0(bank_users), clk_i, rst_ni)
  end
  for (genvar p = 0; p < NumReadPorts; p++) begin : gen_port_checks
    `ACG_ASSERT(read_in_own_slot, port_ram_req[p] |-> port_slot_valid[p], clk_i, rst_ni)
  end
`endif

endmodule
