// Register block 0x06000: scheduler and performance counters.
//
// Function: PERF_CTRL.enable starts and stops counting; writing PERF_CTRL bit 1 = 1 clears every
// counter (the clear wins over a count in the same cycle; bit 1 reads 0). PERF_CYCLES counts
// core cycles, LANE_BUSY[l] the cycles lane l had a channel in its arithmetic stages, and
// LANE_SLOTS[l] the slots granted on lane l, all while enabled. The counters are 32 bits and
// saturate at 2^32 - 1, so an overflowed measurement is seen as such. LANE_LOAD[l] holds the
// busy cycles of lane l in the last completed window of 2^16 core cycles, measured from reset
// whatever PERF_CTRL says.
// Latency: an event is counted one cycle after it. Access: executes when exec_i is high; lanes
// beyond num_lanes, unmapped offsets and writes to counters are refused. Handshakes: none.
// The block port list and decode shape (offset case, refusal, access strobes) are common to
// every acg_regs_* block; the registers, instance split and side effects are this block's own.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_regs_perf #(
  parameter  acg_pkg::acg_cfg_t Cfg      = acg_pkg::AcgCfgDefault,
  localparam int unsigned       NumLanes = Cfg.num_lanes
) (
  input  logic                clk_i,        // core clock
  input  logic                rst_ni,       // core reset
  // Register access
  input  logic                sel_i,        // access for this block
  input  logic                exec_i,       // it executes this cycle
  input  logic [        11:0] addr_i,       // byte offset in the region
  input  logic                write_i,      // write (else read)
  input  logic [        31:0] wdata_i,      // write data
  output logic                stall_o,      // the access must wait
  output logic                error_o,      // refused (SLVERR)
  output logic [        31:0] rdata_o,      // read data
  // Events
  input  logic [NumLanes-1:0] lane_busy_i,  // level: lane l busy this cycle
  input  logic [NumLanes-1:0] lane_slot_i   // pulse: a slot granted on lane l
);

  // Register offsets.
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffCycles = 12'h004;
  localparam logic [11:0] OffLaneBusy = 12'h010;  // + 4 l
  localparam logic [11:0] OffLaneSlots = 12'h020;  // + 4 l
  localparam logic [11:0] OffLaneLoad = 12'h030;  // + 4 l

  // PERF_CTRL bits.
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlClear = 1;

  localparam int unsigned LaneIdxWidth = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned NumCounters = 1 + 2 * NumLanes;
  localparam int unsigned LoadWindowLog2 = 16;  // core cycles per load window, log2
  localparam int unsigned LoadWidth = LoadWindowLog2 + 1;  // 0 .. 2^16 busy cycles

  typedef logic [LaneIdxWidth-1:0] lane_idx_t;

  logic                                          enable_q;
  logic                                          ctrl_write;
  logic                                          clear;
  logic                                          busy_hit;
  logic                                          slots_hit;
  logic                                          load_hit;
  logic      [LoadWindowLog2-1:0]                window_q;
  logic                                          window_end;
  logic      [      NumLanes-1:0][LoadWidth-1:0] load_q;
  lane_idx_t                                     lane_idx;
  logic      [   NumCounters-1:0]                count_evt;
  logic      [   NumCounters-1:0][         31:0] count_q;

  assign stall_o   = 1'b0;
  assign busy_hit  = (addr_i >= OffLaneBusy) && (addr_i < OffLaneBusy + 12'(4 * NumLanes));
  assign slots_hit = (addr_i >= OffLaneSlots) && (addr_i < OffLaneSlots + 12'(4 * NumLanes));
  assign load_hit  = (addr_i >= OffLaneLoad) && (addr_i < OffLaneLoad + 12'(4 * NumLanes));
  assign lane_idx  = lane_idx_t'(addr_i[3:2]);

  // ---------------------------------------------------------------------------------------------
  // Decode and read data; counter 0 is PERF_CYCLES, 1 + l LANE_BUSY[l], 1 + NL + l LANE_SLOTS[l]
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_decode
    error_o = write_i;
    rdata_o = '0;
    if (addr_i == OffCtrl) begin
      rdata_o[CtrlEnable] = enable_q;
      error_o             = 1'b0;
    end else if (addr_i == OffCycles) begin
      rdata_o = count_q[0];
    end else if (busy_hit) begin
      rdata_o = count_q[1+lane_idx];
    end else if (slots_hit) begin
      rdata_o = count_q[1+NumLanes+lane_idx];
    end else if (load_hit) begin
      rdata_o = 32'(load_q[lane_idx]);
    end else begin
      error_o = 1'b1;
    end
    error_o = error_o && sel_i;
  end

  assign ctrl_write = exec_i && write_i && (addr_i == OffCtrl);
  assign clear      = ctrl_write && wdata_i[CtrlClear];

  `ACG_FFL(enable_q, wdata_i[CtrlEnable], ctrl_write, 1'b0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Saturating counters
  // ---------------------------------------------------------------------------------------------
  assign count_evt = {lane_slot_i, lane_busy_i, 1'b1};

  for (genvar cnt = 0; cnt < NumCounters; cnt++) begin : gen_counter
    logic        evt_q;
    logic [31:0] count_d;

    // The event is registered first so that the counter's adder starts from a flop.
    `ACG_FF(evt_q, count_evt[cnt] && enable_q, 1'b0, clk_i, rst_ni)

    always_comb begin : counter_next
      count_d = count_q[cnt];
      if (clear) begin
        count_d = '0;
      end else if (evt_q && !(&count_q[cnt])) begin
        count_d = count_q[cnt] + 1'b1;
      end
    end

    `ACG_FF(count_q[cnt], count_d, '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Lane load: busy cycles per window of 2^16 core cycles
  // ---------------------------------------------------------------------------------------------
  `ACG_FF(window_q, window_q + 1'b1, '0, clk_i, rst_ni)

  assign window_end = &window_q;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_load
    logic                 busy_q;
    logic [LoadWidth-1:0] busy_count_d;
    logic [LoadWidth-1:0] busy_count_q;

    // The busy level is registered first, as for the counters; the window closes with its
    // last cycle counted.
    `ACG_FF(busy_q, lane_busy_i[lane], 1'b0, clk_i, rst_ni)

    always_comb begin : busy_window
      busy_count_d = busy_count_q + LoadWidth'(busy_q);
      if (window_end) begin
        busy_count_d = '0;
      end
    end

    `ACG_FF(busy_count_q, busy_count_d, '0, clk_i, rst_ni)
    `ACG_FFL(load_q[lane], busy_count_q + LoadWidth'(busy_q), window_end, '0, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_lanes, NumLanes <= 4)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(exec_selected, exec_i |-> sel_i, clk_i, rst_ni)
  `ACG_ASSERT(events_known, !$isunknown({lane_busy_i, lane_slot_i}), clk_i, rst_ni)
  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_check_load
    `ACG_ASSERT(load_bound, load_q[lane] <= LoadWidth'(1 << LoadWindowLog2), clk_i, rst_ni)
  end
  // A counter never wraps: it only grows, except on a clear.
  for (genvar cnt = 0; cnt < NumCounters; cnt++) begin : gen_check_counter
    `ACG_ASSERT(counter_monotonic, !$past(clear) |-> count_q[cnt] >= $past(count_q[cnt]), clk_i,
                rst_ni)
  end
`endif

endmodule
