// Register block 0x00000: identification, configuration readout and interrupts.
//
// Function: ID, VERSION and CFG0..CFG2 (read only, from Cfg); IRQ_RAW holds every interrupt
// event since it was last cleared, IRQ_ENABLE selects the bits that interrupt, IRQ_STATUS reads
// IRQ_RAW & IRQ_ENABLE and clears IRQ_RAW bits written 1 (an event in the same cycle wins).
// irq_error_o = OR of enabled bits [7:0], irq_ring_o of [15:8], irq_job_done_o bit 16,
// irq_lock_o bit 24; bits without a source stay 0 and read 0.
// Latency: an event is in IRQ_RAW one cycle after its pulse, on the outputs one cycle later.
// Access: executes in the cycle exec_i is high; writes to read-only registers are refused.
// Handshakes: none.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_regs_irq #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault
) (
  input  logic        clk_i,           // core clock
  input  logic        rst_ni,          // core reset
  // Register access
  input  logic        sel_i,           // the waiting access is for this block
  input  logic        exec_i,          // it executes this cycle (aligned, full strobes)
  input  logic [11:0] addr_i,          // byte offset in the region
  input  logic        write_i,         // write (else read)
  input  logic [31:0] wdata_i,         // write data
  output logic        stall_o,         // the access must wait
  output logic        error_o,         // the access is refused (SLVERR)
  output logic [31:0] rdata_o,         // read data
  // Interrupts
  input  logic [31:0] events_i,        // one-cycle events, IRQ_STATUS bit positions
  output logic        irq_job_done_o,  // level
  output logic        irq_ring_o,      // level
  output logic        irq_lock_o,      // level
  output logic        irq_error_o      // level
);

  // Register offsets.
  localparam logic [11:0] OffId = 12'h000;
  localparam logic [11:0] OffVersion = 12'h004;
  localparam logic [11:0] OffCfg0 = 12'h008;
  localparam logic [11:0] OffCfg1 = 12'h00C;
  localparam logic [11:0] OffCfg2 = 12'h010;
  localparam logic [11:0] OffIrqStatus = 12'h040;
  localparam logic [11:0] OffIrqEnable = 12'h044;
  localparam logic [11:0] OffIrqRaw = 12'h048;

  localparam logic [31:0] IdValue = 32'h4143_4730;  // "ACG0"
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  // Interrupt bits that exist: [6:0] errors, [10:8] rings, [16] job done, [24] lock change.
  localparam logic [31:0] IrqBits = 32'h0101_077F;
  localparam logic [31:0] IrqErrorBits = 32'h0000_00FF;
  localparam logic [31:0] IrqRingBits = 32'h0000_FF00;
  localparam int unsigned IrqJobDoneBit = 16;
  localparam int unsigned IrqLockBit = 24;

  localparam logic [31:0] Cfg0Value = {
    8'(Cfg.num_fingers), 8'(Cfg.num_lanes), 8'(Cfg.num_bands), 8'(Cfg.num_ports)
  };
  localparam logic [31:0] Cfg1Value = {
    8'(Cfg.sbuf_comp_bits), 8'(Cfg.lane_samples), 16'(Cfg.num_channels)
  };
  localparam logic [31:0] Cfg2Value = {
    8'(Cfg.port_sample_bits), 8'(Cfg.num_profiles), 8'(Cfg.mcode_slots), 8'($clog2(Cfg.sbuf_words))
  };

  logic [31:0] raw_d;
  logic [31:0] raw_q;
  logic [31:0] enable_q;
  logic        enable_load;
  logic [31:0] clear;
  logic [31:0] pending;
  logic        irq_job_done_q;
  logic        irq_ring_q;
  logic        irq_lock_q;
  logic        irq_error_q;

  // ---------------------------------------------------------------------------------------------
  // Decode and read data
  // ---------------------------------------------------------------------------------------------
  assign stall_o = 1'b0;
  assign pending = raw_q & enable_q;

  always_comb begin : read_decode
    error_o = 1'b0;
    rdata_o = '0;
    case (addr_i)
      OffId:        rdata_o = IdValue;
      OffVersion:   rdata_o = VersionValue;
      OffCfg0:      rdata_o = Cfg0Value;
      OffCfg1:      rdata_o = Cfg1Value;
      OffCfg2:      rdata_o = Cfg2Value;
      OffIrqStatus: rdata_o = pending;
      OffIrqEnable: rdata_o = enable_q;
      OffIrqRaw:    rdata_o = raw_q;
      default:      error_o = 1'b1;
    endcase
    // Read-only registers refuse writes.
    if (write_i && (addr_i != OffIrqStatus) && (addr_i != OffIrqEnable)) begin
      error_o = 1'b1;
    end
    // The error output only matters for an access to this block.
    error_o = error_o && sel_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt status: set by events, write-one-to-clear, set wins
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status_update
    clear       = (exec_i && write_i && (addr_i == OffIrqStatus)) ? wdata_i : '0;
    enable_load = exec_i && write_i && (addr_i == OffIrqEnable);
    raw_d       = ((raw_q & ~clear) | events_i) & IrqBits;
  end

  `ACG_FF(raw_q, raw_d, '0, clk_i, rst_ni)
  `ACG_FFL(enable_q, wdata_i & IrqBits, enable_load, '0, clk_i, rst_ni)

  `ACG_FF(irq_error_q, |(pending & IrqErrorBits), 1'b0, clk_i, rst_ni)
  `ACG_FF(irq_ring_q, |(pending & IrqRingBits), 1'b0, clk_i, rst_ni)
  `ACG_FF(irq_job_done_q, pending[IrqJobDoneBit], 1'b0, clk_i, rst_ni)
  `ACG_FF(irq_lock_q, pending[IrqLockBit], 1'b0, clk_i, rst_ni)

  assign irq_error_o    = irq_error_q;
  assign irq_ring_o     = irq_ring_q;
  assign irq_job_done_o = irq_job_done_q;
  assign irq_lock_o     = irq_lock_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(events_known, !$isunknown(events_i), clk_i, rst_ni)
  `ACG_ASSERT(exec_selected, exec_i |-> sel_i, clk_i, rst_ni)
  // An event always lands, whatever the host clears in the same cycle.
  `ACG_ASSERT(event_sets_raw, (events_i & IrqBits) != '0 |=> (raw_q & $past(events_i & IrqBits)
                              ) == $past(events_i & IrqBits), clk_i, rst_ni)
`endif

endmodule
