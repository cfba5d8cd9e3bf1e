// Top-level harness of the acg_top tests: acg_top as u_dut with the configuration the file list
// selects, every clock generated here, reset and control pins for the test, and one RF playback
// per port (acg_tb_rf_player). Protocol checkers are bound into acg_top by dv/tb/acg_bind.sv.
//
// Clocks (plusargs of acg_tb_clk_gen, periods and phases in ps): rf<p>_period_ps (81.84 MHz,
// 12219 ps), core_period_ps (409.2 MHz, 2444 ps), bus_period_ps (400 MHz, 2500 ps). Ports start
// with different phases so that no two sample clocks share edges. core_hold_i stops the core
// clock low (taken at its falling edge, so no clock pulse is cut short).
// Outputs towards the test's bus models are delayed by OutputDelayPs: the clocks are generated
// here, so a model woken at a clock edge would otherwise read values already updated by that
// edge; the delayed copies hold the values the design presented at the edge.
// Transfer monitors: every AW, W, B, AR and R handshake of the AXI4 manager port outside the bus
// reset increments a counter next to a copy of its payload (address and B payloads packed in
// the field order of the acg AXI4 structs) and its bus cycle, so that the memory agent's monitor
// wakes once per transfer, not once per cycle.
// Handshakes: those of acg_top's AXI4-Lite, AXI4 and Q-Channel ports, on the test side.
`include "acg/assertions.svh"

module acg_tb_top #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter int unsigned OutputDelayPs = 100,
  parameter int unsigned PlayDepth = 1 << 20,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned PortBits = Cfg.port_sample_bits,
  localparam int unsigned AxilAw = acg_pkg::AxilAddrWidth,
  localparam int unsigned AxiAw = acg_pkg::AxiAddrWidth,
  localparam int unsigned AxiDw = acg_pkg::AxiDataWidth,
  localparam int unsigned AxiIw = acg_pkg::AxiIdWidth,
  localparam int unsigned AxiSw = acg_pkg::AxiStrbWidth,
  localparam int unsigned NumXfer = 5,
  // Packed AW/AR payload: id, addr, len, size, burst, lock, cache, prot, qos.
  localparam int unsigned AxiAxBits = AxiIw + AxiAw + 8 + 3 + 2 + 1 + 4 + 3 + 4,
  localparam int unsigned AxiBBits = AxiIw + 2  // packed B payload: id, resp
) (
  // ---- Clocks (generated here) ------------------------------------------------------------
  output logic                       clk_core_o,        // core clock
  output logic                       clk_bus_o,         // bus clock
  output logic [ NumPorts-1:0]       rf_clk_o,          // sample clock per port
  // ---- Resets and controls (test) -----------------------------------------------------------
  input  logic                       rst_core_ni,       // core reset
  input  logic                       rst_bus_ni,        // bus reset
  input  logic [ NumPorts-1:0]       rf_rst_ni,         // sample reset per port
  input  logic                       test_mode_i,       // DFT mode
  input  logic                       core_hold_i,       // stop the core clock
  input  logic                       time_capture_i,    // timebase capture strobe
  // ---- RF playback (test) -------------------------------------------------------------------
  input  logic [ NumPorts-1:0]       play_load_i,       // toggle: reload rf_port<p>.hex
  input  logic [ NumPorts-1:0]       play_start_i,      // rising: restart, high: play
  input  logic [ NumPorts-1:0][31:0] play_entries_i,    // entries to play per port
  output logic [ NumPorts-1:0][31:0] play_count_o,      // entries played per port
  output logic [ NumPorts-1:0]       play_done_o,       // every entry played
  // ---- AXI4-Lite subordinate (test is the manager) ------------------------------------------
  input  logic [   AxilAw-1:0]       s_axil_awaddr_i,
  input  logic [          2:0]       s_axil_awprot_i,
  input  logic                       s_axil_awvalid_i,
  output logic                       s_axil_awready_o,
  input  logic [         31:0]       s_axil_wdata_i,
  input  logic [          3:0]       s_axil_wstrb_i,
  input  logic                       s_axil_wvalid_i,
  output logic                       s_axil_wready_o,
  output logic [          1:0]       s_axil_bresp_o,
  output logic                       s_axil_bvalid_o,
  input  logic                       s_axil_bready_i,
  input  logic [   AxilAw-1:0]       s_axil_araddr_i,
  input  logic [          2:0]       s_axil_arprot_i,
  input  logic                       s_axil_arvalid_i,
  output logic                       s_axil_arready_o,
  output logic [         31:0]       s_axil_rdata_o,
  output logic [          1:0]       s_axil_rresp_o,
  output logic                       s_axil_rvalid_o,
  input  logic                       s_axil_rready_i,
  // ---- AXI4 manager (test is the memory) ----------------------------------------------------
  output logic [    AxiIw-1:0]       m_axi_awid_o,
  output logic [    AxiAw-1:0]       m_axi_awaddr_o,
  output logic [          7:0]       m_axi_awlen_o,
  output logic [          2:0]       m_axi_awsize_o,
  output logic [          1:0]       m_axi_awburst_o,
  output logic                       m_axi_awlock_o,
  output logic [          3:0]       m_axi_awcache_o,
  output logic [          2:0]       m_axi_awprot_o,
  output logic [          3:0]       m_axi_awqos_o,
  output logic                       m_axi_awvalid_o,
  input  logic                       m_axi_awready_i,
  output logic [    AxiDw-1:0]       m_axi_wdata_o,
  output logic [    AxiSw-1:0]       m_axi_wstrb_o,
  output logic                       m_axi_wlast_o,
  output logic                       m_axi_wvalid_o,
  input  logic                       m_axi_wready_i,
  input  logic [    AxiIw-1:0]       m_axi_bid_i,
  input  logic [          1:0]       m_axi_bresp_i,
  input  logic                       m_axi_bvalid_i,
  output logic                       m_axi_bready_o,
  output logic [    AxiIw-1:0]       m_axi_arid_o,
  output logic [    AxiAw-1:0]       m_axi_araddr_o,
  output logic [          7:0]       m_axi_arlen_o,
  output logic [          2:0]       m_axi_arsize_o,
  output logic [          1:0]       m_axi_arburst_o,
  output logic                       m_axi_arlock_o,
  output logic [          3:0]       m_axi_arcache_o,
  output logic [          2:0]       m_axi_arprot_o,
  output logic [          3:0]       m_axi_arqos_o,
  output logic                       m_axi_arvalid_o,
  input  logic                       m_axi_arready_i,
  input  logic [    AxiIw-1:0]       m_axi_rid_i,
  input  logic [    AxiDw-1:0]       m_axi_rdata_i,
  input  logic [          1:0]       m_axi_rresp_i,
  input  logic                       m_axi_rlast_i,
  input  logic                       m_axi_rvalid_i,
  output logic                       m_axi_rready_o,
  // ---- Q-Channel (test is the controller) ---------------------------------------------------
  input  logic                       qreq_ni,
  output logic                       qaccept_no,
  output logic                       qdeny_o,
  output logic                       qactive_o,
  // ---- Interrupts ---------------------------------------------------------------------------
  output logic                       irq_job_done_o,
  output logic                       irq_ring_o,
  output logic                       irq_lock_o,
  output logic                       irq_error_o,
  // ---- Transfer monitors of the AXI4 manager port (index: 0 AW, 1 W, 2 B, 3 AR, 4 R) --------
  output logic [  NumXfer-1:0][31:0] xfer_count_o,      // handshakes per channel
  output logic [  NumXfer-1:0][31:0] xfer_cycle_o,      // bus cycle of the last one
  output logic [AxiAxBits-1:0]       aw_mon_o,          // payload of the last AW
  output logic                       w_last_mon_o,      // of the last W
  output logic [    AxiSw-1:0]       w_strb_mon_o,
  output logic [ AxiBBits-1:0]       b_mon_o,           // of the last B
  output logic [AxiAxBits-1:0]       ar_mon_o,          // of the last AR
  output logic [    AxiIw-1:0]       r_id_mon_o,        // of the last R beat
  output logic [          1:0]       r_resp_mon_o,
  output logic                       r_last_mon_o
);

  // Design outputs before the delay towards the test.
  typedef struct packed {
    logic             s_axil_awready;
    logic             s_axil_wready;
    logic [1:0]       s_axil_bresp;
    logic             s_axil_bvalid;
    logic             s_axil_arready;
    logic [31:0]      s_axil_rdata;
    logic [1:0]       s_axil_rresp;
    logic             s_axil_rvalid;
    logic [AxiIw-1:0] m_axi_awid;
    logic [AxiAw-1:0] m_axi_awaddr;
    logic [7:0]       m_axi_awlen;
    logic [2:0]       m_axi_awsize;
    logic [1:0]       m_axi_awburst;
    logic             m_axi_awlock;
    logic [3:0]       m_axi_awcache;
    logic [2:0]       m_axi_awprot;
    logic [3:0]       m_axi_awqos;
    logic             m_axi_awvalid;
    logic [AxiDw-1:0] m_axi_wdata;
    logic [AxiSw-1:0] m_axi_wstrb;
    logic             m_axi_wlast;
    logic             m_axi_wvalid;
    logic             m_axi_bready;
    logic [AxiIw-1:0] m_axi_arid;
    logic [AxiAw-1:0] m_axi_araddr;
    logic [7:0]       m_axi_arlen;
    logic [2:0]       m_axi_arsize;
    logic [1:0]       m_axi_arburst;
    logic             m_axi_arlock;
    logic [3:0]       m_axi_arcache;
    logic [2:0]       m_axi_arprot;
    logic [3:0]       m_axi_arqos;
    logic             m_axi_arvalid;
    logic             m_axi_rready;
    logic             qaccept_n;
    logic             qdeny;
    logic             qactive;
    logic             irq_job_done;
    logic             irq_ring;
    logic             irq_lock;
    logic             irq_error;
  } dut_out_t;

  dut_out_t                              dut_out;
  logic                                  clk_core_free;
  logic                                  core_hold_q;
  logic     [NumPorts-1:0]               rf_valid;
  logic     [NumPorts-1:0][PortBits-1:0] rf_i;
  logic     [NumPorts-1:0][PortBits-1:0] rf_q;

  // ---------------------------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------------------------
  acg_tb_clk_gen #(
    .Name    ("core"),
    .PeriodPs(2444)
  ) u_clk_core (
    .clk_o(clk_core_free)
  );

  acg_tb_clk_gen #(
    .Name    ("bus"),
    .PeriodPs(2500)
  ) u_clk_bus (
    .clk_o(clk_bus_o)
  );

  // The hold is taken while the free clock is low, so the gated clock has only whole pulses.
  always_latch begin : core_clock_hold
    if (!clk_core_free) begin
      core_hold_q = core_hold_i;
    end
  end

  assign clk_core_o = clk_core_free && !core_hold_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    acg_tb_clk_gen #(
      .Name    ($sformatf("rf%0d", p)),
      .PeriodPs(12219)
    ) u_clk_rf (
      .clk_o(rf_clk_o[p])
    );

    acg_tb_rf_player #(
      .PortBits(PortBits),
      .Depth   (PlayDepth),
      .Index   (p)
    ) u_player (
      .clk_i        (rf_clk_o[p]),
      .load_i       (play_load_i[p]),
      .start_i      (play_start_i[p]),
      .num_entries_i(play_entries_i[p]),
      .valid_o      (rf_valid[p]),
      .i_o          (rf_i[p]),
      .q_o          (rf_q[p]),
      .played_o     (play_count_o[p]),
      .done_o       (play_done_o[p])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------------
  acg_top #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_core_i      (clk_core_o),
    .rst_core_ni     (rst_core_ni),
    .clk_bus_i       (clk_bus_o),
    .rst_bus_ni      (rst_bus_ni),
    .rf_clk_i        (rf_clk_o),
    .rf_rst_ni       (rf_rst_ni),
    .test_mode_i     (test_mode_i),
    .rf_valid_i      (rf_valid),
    .rf_i_i          (rf_i),
    .rf_q_i          (rf_q),
    .time_capture_i  (time_capture_i),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(dut_out.s_axil_awready),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (dut_out.s_axil_wready),
    .s_axil_bresp_o  (dut_out.s_axil_bresp),
    .s_axil_bvalid_o (dut_out.s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(dut_out.s_axil_arready),
    .s_axil_rdata_o  (dut_out.s_axil_rdata),
    .s_axil_rresp_o  (dut_out.s_axil_rresp),
    .s_axil_rvalid_o (dut_out.s_axil_rvalid),
    .s_axil_rready_i (s_axil_rready_i),
    .m_axi_awid_o    (dut_out.m_axi_awid),
    .m_axi_awaddr_o  (dut_out.m_axi_awaddr),
    .m_axi_awlen_o   (dut_out.m_axi_awlen),
    .m_axi_awsize_o  (dut_out.m_axi_awsize),
    .m_axi_awburst_o (dut_out.m_axi_awburst),
    .m_axi_awlock_o  (dut_out.m_axi_awlock),
    .m_axi_awcache_o (dut_out.m_axi_awcache),
    .m_axi_awprot_o  (dut_out.m_axi_awprot),
    .m_axi_awqos_o   (dut_out.m_axi_awqos),
    .m_axi_awvalid_o (dut_out.m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (dut_out.m_axi_wdata),
    .m_axi_wstrb_o   (dut_out.m_axi_wstrb),
    .m_axi_wlast_o   (dut_out.m_axi_wlast),
    .m_axi_wvalid_o  (dut_out.m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (dut_out.m_axi_bready),
    .m_axi_arid_o    (dut_out.m_axi_arid),
    .m_axi_araddr_o  (dut_out.m_axi_araddr),
    .m_axi_arlen_o   (dut_out.m_axi_arlen),
    .m_axi_arsize_o  (dut_out.m_axi_arsize),
    .m_axi_arburst_o (dut_out.m_axi_arburst),
    .m_axi_arlock_o  (dut_out.m_axi_arlock),
    .m_axi_arcache_o (dut_out.m_axi_arcache),
    .m_axi_arprot_o  (dut_out.m_axi_arprot),
    .m_axi_arqos_o   (dut_out.m_axi_arqos),
    .m_axi_arvalid_o (dut_out.m_axi_arvalid),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (dut_out.m_axi_rready),
    .qreq_ni         (qreq_ni),
    .qaccept_no      (dut_out.qaccept_n),
    .qdeny_o         (dut_out.qdeny),
    .qactive_o       (dut_out.qactive),
    .irq_job_done_o  (dut_out.irq_job_done),
    .irq_ring_o      (dut_out.irq_ring),
    .irq_lock_o      (dut_out.irq_lock),
    .irq_error_o     (dut_out.irq_error)
  );

  // ---------------------------------------------------------------------------------------------
  // Design outputs towards the test, delayed (see the header)
  // ---------------------------------------------------------------------------------------------
  dut_out_t dut_out_dly;

  assign #(OutputDelayPs * 1ps) dut_out_dly      = dut_out;

  assign                        s_axil_awready_o = dut_out_dly.s_axil_awready;
  assign                        s_axil_wready_o  = dut_out_dly.s_axil_wready;
  assign                        s_axil_bresp_o   = dut_out_dly.s_axil_bresp;
  assign                        s_axil_bvalid_o  = dut_out_dly.s_axil_bvalid;
  assign                        s_axil_arready_o = dut_out_dly.s_axil_arready;
  assign                        s_axil_rdata_o   = dut_out_dly.s_axil_rdata;
  assign                        s_axil_rresp_o   = dut_out_dly.s_axil_rresp;
  assign                        s_axil_rvalid_o  = dut_out_dly.s_axil_rvalid;
  assign                        m_axi_awid_o     = dut_out_dly.m_axi_awid;
  assign                        m_axi_awaddr_o   = dut_out_dly.m_axi_awaddr;
  assign                        m_axi_awlen_o    = dut_out_dly.m_axi_awlen;
  assign                        m_axi_awsize_o   = dut_out_dly.m_axi_awsize;
  assign                        m_axi_awburst_o  = dut_out_dly.m_axi_awburst;
  assign                        m_axi_awlock_o   = dut_out_dly.m_axi_awlock;
  assign                        m_axi_awcache_o  = dut_out_dly.m_axi_awcache;
  assign                        m_axi_awprot_o   = dut_out_dly.m_axi_awprot;
  assign                        m_axi_awqos_o    = dut_out_dly.m_axi_awqos;
  assign                        m_axi_awvalid_o  = dut_out_dly.m_axi_awvalid;
  assign                        m_axi_wdata_o    = dut_out_dly.m_axi_wdata;
  assign                        m_axi_wstrb_o    = dut_out_dly.m_axi_wstrb;
  assign                        m_axi_wlast_o    = dut_out_dly.m_axi_wlast;
  assign                        m_axi_wvalid_o   = dut_out_dly.m_axi_wvalid;
  assign                        m_axi_bready_o   = dut_out_dly.m_axi_bready;
  assign                        m_axi_arid_o     = dut_out_dly.m_axi_arid;
  assign                        m_axi_araddr_o   = dut_out_dly.m_axi_araddr;
  assign                        m_axi_arlen_o    = dut_out_dly.m_axi_arlen;
  assign                        m_axi_arsize_o   = dut_out_dly.m_axi_arsize;
  assign                        m_axi_arburst_o  = dut_out_dly.m_axi_arburst;
  assign                        m_axi_arlock_o   = dut_out_dly.m_axi_arlock;
  assign                        m_axi_arcache_o  = dut_out_dly.m_axi_arcache;
  assign                        m_axi_arprot_o   = dut_out_dly.m_axi_arprot;
  assign                        m_axi_arqos_o    = dut_out_dly.m_axi_arqos;
  assign                        m_axi_arvalid_o  = dut_out_dly.m_axi_arvalid;
  assign                        m_axi_rready_o   = dut_out_dly.m_axi_rready;
  assign                        qaccept_no       = dut_out_dly.qaccept_n;
  assign                        qdeny_o          = dut_out_dly.qdeny;
  assign                        qactive_o        = dut_out_dly.qactive;
  assign                        irq_job_done_o   = dut_out_dly.irq_job_done;
  assign                        irq_ring_o       = dut_out_dly.irq_ring;
  assign                        irq_lock_o       = dut_out_dly.irq_lock;
  assign                        irq_error_o      = dut_out_dly.irq_error;

  // ---------------------------------------------------------------------------------------------
  // AXI4 transfer monitors (bus clock; the design's outputs before the delay, the test's inputs)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XferAw = 0;
  localparam int unsigned XferW = 1;
  localparam int unsigned XferB = 2;
  localparam int unsigned XferAr = 3;
  localparam int unsigned XferR = 4;

  logic [NumXfer-1:0] xfer_hs;
  logic [       31:0] bus_cycle_q;

  initial begin
    bus_cycle_q  = '0;
    xfer_count_o = '0;
  end

  always @(posedge clk_bus_o) bus_cycle_q <= bus_cycle_q + 32'd1;

  assign xfer_hs[XferAw] = dut_out.m_axi_awvalid && m_axi_awready_i;
  assign xfer_hs[XferW]  = dut_out.m_axi_wvalid && m_axi_wready_i;
  assign xfer_hs[XferB]  = m_axi_bvalid_i && dut_out.m_axi_bready;
  assign xfer_hs[XferAr] = dut_out.m_axi_arvalid && m_axi_arready_i;
  assign xfer_hs[XferR]  = m_axi_rvalid_i && dut_out.m_axi_rready;

  for (genvar x = 0; x < NumXfer; x++) begin : gen_xfer
    always @(posedge clk_bus_o) begin : count_xfer
      if (rst_bus_ni && xfer_hs[x]) begin
        xfer_count_o[x] <= xfer_count_o[x] + 32'd1;
        xfer_cycle_o[x] <= bus_cycle_q;
      end
    end
  end

  // Payload copies of the last handshake of each channel, written with its count.
  always @(posedge clk_bus_o) begin : capture_payloads
    if (rst_bus_ni && xfer_hs[XferAw]) begin
      aw_mon_o <= {
        dut_out.m_axi_awid,
        dut_out.m_axi_awaddr,
        dut_out.m_axi_awlen,
        dut_out.m_axi_awsize,
        dut_out.m_axi_awburst,
        dut_out.m_axi_awlock,
        dut_out.m_axi_awcache,
        dut_out.m_axi_awprot,
        dut_out.m_axi_awqos
      };
    end
    if (rst_bus_ni && xfer_hs[XferW]) begin
      w_last_mon_o <= dut_out.m_axi_wlast;
      w_strb_mon_o <= dut_out.m_axi_wstrb;
    end
    if (rst_bus_ni && xfer_hs[XferB]) begin
      b_mon_o <= {m_axi_bid_i, m_axi_bresp_i};
    end
    if (rst_bus_ni && xfer_hs[XferAr]) begin
      ar_mon_o <= {
        dut_out.m_axi_arid,
        dut_out.m_axi_araddr,
        dut_out.m_axi_arlen,
        dut_out.m_axi_arsize,
        dut_out.m_axi_arburst,
        dut_out.m_axi_arlock,
        dut_out.m_axi_arcache,
        dut_out.m_axi_arprot,
        dut_out.m_axi_arqos
      };
    end
    if (rst_bus_ni && xfer_hs[XferR]) begin
      r_id_mon_o   <= m_axi_rid_i;
      r_resp_mon_o <= m_axi_rresp_i;
      r_last_mon_o <= m_axi_rlast_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_delay, (OutputDelayPs > 0) && (OutputDelayPs < 1000))

endmodule
