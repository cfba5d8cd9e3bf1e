// Bus-clock wake request: QACTIVE from an AXI4-Lite access while the block is quiesced.
//
// Function: quiesced_i (a core-clock flop) crosses into the bus clock through acg_sync; while
// that copy is high, an AW or AR valid at the AXI4-Lite pins sets wake_o, which stays high
// until the copy falls (Q_EXIT seen). It needs no core clock edge, so it works while the power
// controller has stopped the core clock; acg_pwr ORs it with the core-clock QACTIVE flop.
// Latency: wake_o rises one bus cycle after the valid; falls 3 bus cycles after quiesced_i.
// Handshakes: none (QACTIVE is a hint without handshake).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_pwr_wake #(
  parameter int unsigned SyncStages = 2  // synchronizer stages of quiesced_i
) (
  input  logic clk_bus_i,   // bus clock
  input  logic rst_bus_ni,  // bus reset, synchronized
  input  logic quiesced_i,  // Q_STOPPED (core-clock flop)
  input  logic aw_valid_i,  // AXI4-Lite AWVALID at the pins
  input  logic ar_valid_i,  // AXI4-Lite ARVALID at the pins
  output logic wake_o       // an access waits while quiesced (bus-clock flop)
);

  logic quiesced_bus;
  logic wake_d;
  logic wake_q;

  acg_sync #(
    .Width     (1),
    .Stages    (SyncStages),
    .ResetValue(1'b0)
  ) u_sync_quiesced (
    .clk_i (clk_bus_i),
    .rst_ni(rst_bus_ni),
    .d_i   (quiesced_i),
    .q_o   (quiesced_bus)
  );

  assign wake_d = quiesced_bus && (wake_q || aw_valid_i || ar_valid_i);

  `ACG_FF(wake_q, wake_d, 1'b0, clk_bus_i, rst_bus_ni)

  assign wake_o = wake_q;

  // ---- Parameter checks ----------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_sync_stages, SyncStages >= 2)

  // ---- Assertions ----------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({quiesced_bus, aw_valid_i, ar_valid_i}), clk_bus_i,
              rst_bus_ni)
  `ACG_ASSERT(wake_only_quiesced, wake_o |-> $past(quiesced_bus), clk_bus_i, rst_bus_ni)
  `ACG_ASSERT(wake_on_access, quiesced_bus && (aw_valid_i || ar_valid_i) |=> wake_o, clk_bus_i,
              rst_bus_ni)
  `ACG_COVER(cover_wake, $rose(wake_o), clk_bus_i, rst_bus_ni)
`endif

endmodule
