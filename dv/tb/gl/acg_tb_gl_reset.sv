// Gate-level reset check of a synthesized acg_top netlist (make gl-reset): every flop starts
// unknown, as in Icarus without initial values; the three clocks run at their nominal periods;
// all resets are asserted at time 0 and released after ResetCycles core cycles; every control
// output must then be known in each core cycle from SettleCycles after the release for
// CheckCycles cycles. Inputs are idle (no AXI traffic, no RF sample, Q-Channel in Q_RUN).
// Prints "GL-RESET PASS" or, per unknown output, its name and time and then "GL-RESET FAIL".
// Port widths come from the netlist: inputs are tied with unsized constants, and only the
// one-bit control outputs are connected.
`timescale 1ns / 1ps

module acg_tb_gl_reset;

  localparam realtime CoreHalf = 1.2219;  // 409.2 MHz
  localparam realtime BusHalf = 1.25;  // 400 MHz
  localparam realtime RfHalf = 6.10945;  // 81.84 MHz
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned NumControl = 17;

  logic clk_core = 1'b0;
  logic clk_bus = 1'b0;
  logic clk_rf = 1'b0;
  logic rst_n = 1'b0;
  logic [NumControl-1:0] control;

  always #(CoreHalf) clk_core = !clk_core;
  always #(BusHalf) clk_bus = !clk_bus;
  always #(RfHalf) clk_rf = !clk_rf;

  acg_top u_dut (
    .clk_core_i      (clk_core),
    .rst_core_ni     (rst_n),
    .clk_bus_i       (clk_bus),
    .rst_bus_ni      (rst_n),
    .rf_clk_i        ({4{clk_rf}}),
    .rf_rst_ni       ({4{rst_n}}),
    .test_mode_i     (1'b0),
    .rf_valid_i      ('0),
    .rf_i_i          ('0),
    .rf_q_i          ('0),
    .time_capture_i  (1'b0),
    .s_axil_awaddr_i ('0),
    .s_axil_awprot_i ('0),
    .s_axil_awvalid_i(1'b0),
    .s_axil_awready_o(control[0]),
    .s_axil_wdata_i  ('0),
    .s_axil_wstrb_i  ('0),
    .s_axil_wvalid_i (1'b0),
    .s_axil_wready_o (control[1]),
    .s_axil_bvalid_o (control[2]),
    .s_axil_bready_i (1'b1),
    .s_axil_araddr_i ('0),
    .s_axil_arprot_i ('0),
    .s_axil_arvalid_i(1'b0),
    .s_axil_arready_o(control[3]),
    .s_axil_rvalid_o (control[4]),
    .s_axil_rready_i (1'b1),
    .m_axi_awvalid_o (control[5]),
    .m_axi_awready_i (1'b0),
    .m_axi_wvalid_o  (control[6]),
    .m_axi_wready_i  (1'b0),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   ('0),
    .m_axi_bvalid_i  (1'b0),
    .m_axi_bready_o  (control[7]),
    .m_axi_arvalid_o (control[8]),
    .m_axi_arready_i (1'b0),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   ('0),
    .m_axi_rresp_i   ('0),
    .m_axi_rlast_i   (1'b0),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (control[9]),
    .qreq_ni         (1'b1),
    .qaccept_no      (control[10]),
    .qdeny_o         (control[11]),
    .qactive_o       (control[12]),
    .irq_job_done_o  (control[13]),
    .irq_ring_o      (control[14]),
    .irq_lock_o      (control[15]),
    .irq_error_o     (control[16])
  );

  // Name of control output k (the order of the connections above).
  function automatic string control_name(int unsigned k);
    case (k)
      0: return "s_axil_awready_o";
      1: return "s_axil_wready_o";
      2: return "s_axil_bvalid_o";
      3: return "s_axil_arready_o";
      4: return "s_axil_rvalid_o";
      5: return "m_axi_awvalid_o";
      6: return "m_axi_wvalid_o";
      7: return "m_axi_bready_o";
      8: return "m_axi_arvalid_o";
      9: return "m_axi_rready_o";
      10: return "qaccept_no";
      11: return "qdeny_o";
      12: return "qactive_o";
      13: return "irq_job_done_o";
      14: return "irq_ring_o";
      15: return "irq_lock_o";
      default: return "irq_error_o";
    endcase
  endfunction

  initial begin : check
    int unsigned unknown;
    unknown = 0;
    repeat (ResetCycles) @(posedge clk_core);
    rst_n = 1'b1;
    repeat (SettleCycles) @(posedge clk_core);
    repeat (CheckCycles) begin
      @(negedge clk_core);
      for (int unsigned k = 0; k < NumControl; k++) begin
        if ($isunknown(control[k])) begin
          if (unknown < 50) begin
            $display("GL-RESET unknown %s = %b at %t", control_name(k), control[k], $realtime);
          end
          unknown++;
        end
      end
    end
    if (unknown == 0) begin
      $display("GL-RESET PASS: %0d control outputs known for %0d core cycles from %0d after reset",
               NumControl, CheckCycles, SettleCycles);
    end else begin
      $display("GL-RESET FAIL: %0d unknown control-output samples", unknown);
    end
    $finish;
  end

endmodule
