// Test harness of the results DMA (acg_dma) in the configuration of the file list
// (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core and bus clocks (plusargs core_period_ps, bus_period_ps and the
// matching _phase_ps of acg_tb_clk_gen) and synchronizes the two reset inputs as acg_top does
// (acg_rst_sync). The record inputs, the read client and the AXI4 memory are the test's; the
// AXI4 manager is flattened to m_axi_* ports for cocotbext-axi, and the bound acg_axi_checker
// (dv/tb/dma/acg_tb_dma_bind.sv) checks it. Design outputs towards the test are delayed by
// OutputDelayPs: the clocks are generated here, so a model woken at a clock edge would otherwise
// read values already updated by that edge.
// Register port: the test toggles reg_go_i with an access on reg_*_i; the answer lands in
// reg_rdata_o / reg_error_o when reg_done_count_o increments. In between, a poller reads
// RING_WR of every ring enabled in poll_en_i, one access at a time, and counts each change
// of the value read (poll_chg_count_o), so that every update of a write index is seen within a
// few cycles. Transfer monitors: every AW, W, B, AR and R handshake, every ring and error event
// outside reset increments a counter next to a copy of its payload and its cycle number, so
// that a test monitor wakes once per transfer, not once per cycle.
`include "acg/assertions.svh"

module acg_tb_dma
  import acg_tb_dma_pkg::*;
#(
  parameter int unsigned OutputDelayPs = 100,  // design outputs -> test
  parameter int unsigned RegTimeoutCycles = 256,  // longest register access, core cycles
  localparam int unsigned NumRings = 3,
  localparam int unsigned NumXfer = 5,
  localparam int unsigned AxiAw = acg_pkg::AxiAddrWidth,
  localparam int unsigned AxiDw = acg_pkg::AxiDataWidth,
  localparam int unsigned AxiIw = acg_pkg::AxiIdWidth,
  localparam int unsigned AxiSw = acg_pkg::AxiStrbWidth,
  localparam int unsigned RegAw = acg_pkg::RegAddrWidth
) (
  // ---- Clocks (generated here), configuration, cycle counts --------------------------------
  output logic                               clk_core_o,         // core clock
  output logic                               clk_bus_o,          // bus clock
  output logic          [         7:0]       num_fingers_o,      // configuration built
  output logic          [         7:0]       num_lanes_o,
  output logic          [        15:0]       epoch_rec_bits_o,   // $bits(epoch_rec_in_t)
  output logic          [        31:0]       core_cycle_o,       // core edges since time 0
  output logic          [        31:0]       bus_cycle_o,        // bus edges since time 0
  // ---- Resets (test; synchronized here) ----------------------------------------------------
  input  logic                               rst_core_ni,
  input  logic                               rst_bus_ni,
  // ---- Record inputs (test) ----------------------------------------------------------------
  input  logic                               epoch_valid_i,      // epoch records (one stream)
  output logic                               epoch_ready_o,
  input  epoch_rec_in_t                      epoch_i,
  input  logic                               map_valid_i,        // correlation-map beats
  output logic                               map_ready_o,
  input  rec_beat_t                          map_i,
  input  logic                               snap_valid_i,       // snapshot beats
  output logic                               snap_ready_o,
  input  rec_beat_t                          snap_i,
  // ---- Read client (test) ------------------------------------------------------------------
  input  logic                               rd_req_valid_i,
  output logic                               rd_req_ready_o,
  input  dma_rd_req_t                        rd_req_i,
  output logic                               rd_rsp_valid_o,
  input  logic                               rd_rsp_ready_i,
  output dma_rd_rsp_t                        rd_rsp_o,
  // ---- Register port (test) and RING_WR poller ---------------------------------------------
  input  logic                               reg_go_i,           // toggle: one access
  input  logic          [   RegAw-1:0]       reg_addr_i,
  input  logic                               reg_write_i,
  input  logic          [        31:0]       reg_wdata_i,
  input  logic          [         3:0]       reg_wstrb_i,
  output logic          [        31:0]       reg_done_count_o,   // test accesses answered
  output logic          [        31:0]       reg_rdata_o,        // answer of the last one
  output logic                               reg_error_o,
  input  logic          [NumRings-1:0]       poll_en_i,          // rings whose RING_WR is read
  output logic          [NumRings-1:0][31:0] poll_wr_o,          // last RING_WR read per ring
  output logic          [NumRings-1:0][31:0] poll_chg_count_o,   // changes of that value
  output logic          [NumRings-1:0][31:0] poll_chg_cycle_o,   // core cycle of the last one
  // ---- Events and status -------------------------------------------------------------------
  output logic          [NumRings-1:0][31:0] evt_ring_count_o,   // threshold events per ring
  output logic          [NumRings-1:0][31:0] evt_ring_cycle_o,   // core cycle of the last one
  output logic          [        31:0]       evt_error_count_o,  // error events
  output logic          [        31:0]       evt_error_cycle_o,
  output logic                               idle_o,
  // ---- AXI4 manager (test is the memory) ---------------------------------------------------
  output logic          [   AxiIw-1:0]       m_axi_awid_o,
  output logic          [   AxiAw-1:0]       m_axi_awaddr_o,
  output logic          [         7:0]       m_axi_awlen_o,
  output logic          [         2:0]       m_axi_awsize_o,
  output logic          [         1:0]       m_axi_awburst_o,
  output logic                               m_axi_awlock_o,
  output logic          [         3:0]       m_axi_awcache_o,
  output logic          [         2:0]       m_axi_awprot_o,
  output logic          [         3:0]       m_axi_awqos_o,
  output logic                               m_axi_awvalid_o,
  input  logic                               m_axi_awready_i,
  output logic          [   AxiDw-1:0]       m_axi_wdata_o,
  output logic          [   AxiSw-1:0]       m_axi_wstrb_o,
  output logic                               m_axi_wlast_o,
  output logic                               m_axi_wvalid_o,
  input  logic                               m_axi_wready_i,
  input  logic          [   AxiIw-1:0]       m_axi_bid_i,
  input  logic          [         1:0]       m_axi_bresp_i,
  input  logic                               m_axi_bvalid_i,
  output logic                               m_axi_bready_o,
  output logic          [   AxiIw-1:0]       m_axi_arid_o,
  output logic          [   AxiAw-1:0]       m_axi_araddr_o,
  output logic          [         7:0]       m_axi_arlen_o,
  output logic          [         2:0]       m_axi_arsize_o,
  output logic          [         1:0]       m_axi_arburst_o,
  output logic                               m_axi_arlock_o,
  output logic          [         3:0]       m_axi_arcache_o,
  output logic          [         2:0]       m_axi_arprot_o,
  output logic          [         3:0]       m_axi_arqos_o,
  output logic                               m_axi_arvalid_o,
  input  logic                               m_axi_arready_i,
  input  logic          [   AxiIw-1:0]       m_axi_rid_i,
  input  logic          [   AxiDw-1:0]       m_axi_rdata_i,
  input  logic          [         1:0]       m_axi_rresp_i,
  input  logic                               m_axi_rlast_i,
  input  logic                               m_axi_rvalid_i,
  output logic                               m_axi_rready_o,
  // ---- Transfer monitors (index: 0 AW, 1 W, 2 B, 3 AR, 4 R) --------------------------------
  output logic          [ NumXfer-1:0][31:0] xfer_count_o,       // handshakes per channel
  output logic          [ NumXfer-1:0][31:0] xfer_cycle_o,       // bus cycle of the last one
  output axi_aw_t                            aw_mon_o,           // payload of the last AW
  output logic                               w_last_mon_o,       // of the last W
  output logic          [   AxiSw-1:0]       w_strb_mon_o,
  output logic          [        31:0]       w_stall_count_o,    // cycles W valid, not ready
  output axi_b_t                             b_mon_o,            // of the last B
  output axi_ar_t                            ar_mon_o,           // of the last AR
  output logic          [   AxiIw-1:0]       r_id_mon_o,         // of the last R beat
  output logic          [         1:0]       r_resp_mon_o,
  output logic                               r_last_mon_o
);

  localparam logic [RegAw-1:0] RingWindow = RegAw'(32'h0_8000);
  localparam logic [RegAw-1:0] RingStride = RegAw'(32'h40);
  localparam logic [RegAw-1:0] RingWrOffset = RegAw'(32'h10);
  localparam int unsigned RingIdxWidth = 2;

  typedef logic [RingIdxWidth-1:0] ring_idx_t;

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets, cycle counts
  // ---------------------------------------------------------------------------------------------
  logic clk_core;
  logic clk_bus;
  logic rst_core_n;
  logic rst_bus_n;

  acg_tb_clk_gen #(
    .Name    ("core"),
    .PeriodPs(2444)
  ) u_clk_core (
    .clk_o(clk_core)
  );

  acg_tb_clk_gen #(
    .Name    ("bus"),
    .PeriodPs(2500)
  ) u_clk_bus (
    .clk_o(clk_bus)
  );

  assign clk_core_o = clk_core;
  assign clk_bus_o  = clk_bus;

  acg_rst_sync u_rst_sync_core (
    .clk_i      (clk_core),
    .rst_ni     (rst_core_ni),
    .test_mode_i(1'b0),
    .rst_no     (rst_core_n)
  );

  acg_rst_sync u_rst_sync_bus (
    .clk_i      (clk_bus),
    .rst_ni     (rst_bus_ni),
    .test_mode_i(1'b0),
    .rst_no     (rst_bus_n)
  );

  assign num_fingers_o = 8'(Cfg.num_fingers);
  assign num_lanes_o = 8'(Cfg.num_lanes);
  // The test packs the structs itself and checks its layout against this width.
  assign epoch_rec_bits_o = 16'($bits(epoch_rec_in_t));

  // The counts and monitor copies are the test's time base: they start at 0 and no reset of
  // the design clears them (plain always blocks, as the initial block writes them too).
  initial begin
    core_cycle_o      = '0;
    bus_cycle_o       = '0;
    reg_done_count_o  = '0;
    poll_chg_count_o  = '0;
    evt_ring_count_o  = '0;
    evt_error_count_o = '0;
    xfer_count_o      = '0;
    w_stall_count_o   = '0;
    poll_wr_o         = '0;
  end

  always @(posedge clk_core) core_cycle_o <= core_cycle_o + 32'd1;
  always @(posedge clk_bus) bus_cycle_o <= bus_cycle_o + 32'd1;

  // ---------------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------------
  logic                             epoch_ready;
  logic                             map_ready;
  logic                             snap_ready;
  logic                             rd_req_ready;
  logic                             rd_rsp_valid;
  dma_rd_rsp_t                      rd_rsp;
  logic                             reg_req_valid;
  acg_pkg::reg_req_t                reg_req;
  logic                             reg_rsp_valid;
  acg_pkg::reg_rsp_t                reg_rsp;
  axi_req_t                         axi_req;
  axi_rsp_t                         axi_rsp;
  logic              [NumRings-1:0] evt_ring;
  logic                             evt_error;
  logic                             idle;

  logic                             unused_drained;
  logic              [         1:0] unused_drain_blocked;
  logic                             unused_evt_pending;

  acg_dma #(
    .Cfg           (Cfg),
    .epoch_rec_in_t(epoch_rec_in_t),
    .rec_beat_t    (rec_beat_t),
    .dma_rd_req_t  (dma_rd_req_t),
    .dma_rd_rsp_t  (dma_rd_rsp_t),
    .reg_req_t     (acg_pkg::reg_req_t),
    .reg_rsp_t     (acg_pkg::reg_rsp_t),
    .axi_req_t     (axi_req_t),
    .axi_rsp_t     (axi_rsp_t)
  ) u_dut (
    .clk_core_i     (clk_core),
    .rst_core_ni    (rst_core_n),
    .clk_bus_i      (clk_bus),
    .rst_bus_ni     (rst_bus_n),
    .epoch_valid_i  (epoch_valid_i),
    .epoch_ready_o  (epoch_ready),
    .epoch_i        (epoch_i),
    .map_valid_i    (map_valid_i),
    .map_ready_o    (map_ready),
    .map_i          (map_i),
    .snap_valid_i   (snap_valid_i),
    .snap_ready_o   (snap_ready),
    .snap_i         (snap_i),
    .rd_req_valid_i (rd_req_valid_i),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req_i),
    .rd_rsp_valid_o (rd_rsp_valid),
    .rd_rsp_ready_i (rd_rsp_ready_i),
    .rd_rsp_o       (rd_rsp),
    .reg_req_valid_i(reg_req_valid),
    .reg_req_i      (reg_req),
    .reg_rsp_valid_o(reg_rsp_valid),
    .reg_rsp_o      (reg_rsp),
    .axi_req_o      (axi_req),
    .axi_rsp_i      (axi_rsp),
    .evt_ring_o     (evt_ring),
    .evt_error_o    (evt_error),
    .idle_o         (idle),
    // Quiesce drain of power control: not driven by the unit's tests.
    .drain_i        (1'b0),
    .drained_o      (unused_drained),
    .drain_blocked_o(unused_drain_blocked),
    .evt_pending_o  (unused_evt_pending)
  );

  // AXI4 responses from the test's memory.
  always_comb begin : axi_rsp_from_test
    axi_rsp          = '0;
    axi_rsp.aw_ready = m_axi_awready_i;
    axi_rsp.w_ready  = m_axi_wready_i;
    axi_rsp.b.id     = m_axi_bid_i;
    axi_rsp.b.resp   = m_axi_bresp_i;
    axi_rsp.b_valid  = m_axi_bvalid_i;
    axi_rsp.ar_ready = m_axi_arready_i;
    axi_rsp.r.id     = m_axi_rid_i;
    axi_rsp.r.data   = m_axi_rdata_i;
    axi_rsp.r.resp   = m_axi_rresp_i;
    axi_rsp.r.last   = m_axi_rlast_i;
    axi_rsp.r_valid  = m_axi_rvalid_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Design outputs towards the test, delayed (see the header)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        epoch_ready;
    logic        map_ready;
    logic        snap_ready;
    logic        rd_req_ready;
    logic        rd_rsp_valid;
    dma_rd_rsp_t rd_rsp;
    logic        idle;
    axi_req_t    axi_req;
  } dut_out_t;

  dut_out_t dut_out;
  dut_out_t dut_out_dly;

  assign dut_out = '{
      epoch_ready: epoch_ready,
      map_ready: map_ready,
      snap_ready: snap_ready,
      rd_req_ready: rd_req_ready,
      rd_rsp_valid: rd_rsp_valid,
      rd_rsp: rd_rsp,
      idle: idle,
      axi_req: axi_req
    };

  assign #(OutputDelayPs * 1ps) dut_out_dly = dut_out;

  assign epoch_ready_o = dut_out_dly.epoch_ready;
  assign map_ready_o = dut_out_dly.map_ready;
  assign snap_ready_o = dut_out_dly.snap_ready;
  assign rd_req_ready_o = dut_out_dly.rd_req_ready;
  assign rd_rsp_valid_o = dut_out_dly.rd_rsp_valid;
  assign rd_rsp_o = dut_out_dly.rd_rsp;
  assign idle_o = dut_out_dly.idle;
  assign m_axi_awid_o = dut_out_dly.axi_req.aw.id;
  assign m_axi_awaddr_o = dut_out_dly.axi_req.aw.addr;
  assign m_axi_awlen_o = dut_out_dly.axi_req.aw.len;
  assign m_axi_awsize_o = dut_out_dly.axi_req.aw.size;
  assign m_axi_awburst_o = dut_out_dly.axi_req.aw.burst;
  assign m_axi_awlock_o = dut_out_dly.axi_req.aw.lock;
  assign m_axi_awcache_o = dut_out_dly.axi_req.aw.cache;
  assign m_axi_awprot_o = dut_out_dly.axi_req.aw.prot;
  assign m_axi_awqos_o = dut_out_dly.axi_req.aw.qos;
  assign m_axi_awvalid_o = dut_out_dly.axi_req.aw_valid;
  assign m_axi_wdata_o = dut_out_dly.axi_req.w.data;
  assign m_axi_wstrb_o = dut_out_dly.axi_req.w.strb;
  assign m_axi_wlast_o = dut_out_dly.axi_req.w.last;
  assign m_axi_wvalid_o = dut_out_dly.axi_req.w_valid;
  assign m_axi_bready_o = dut_out_dly.axi_req.b_ready;
  assign m_axi_arid_o = dut_out_dly.axi_req.ar.id;
  assign m_axi_araddr_o = dut_out_dly.axi_req.ar.addr;
  assign m_axi_arlen_o = dut_out_dly.axi_req.ar.len;
  assign m_axi_arsize_o = dut_out_dly.axi_req.ar.size;
  assign m_axi_arburst_o = dut_out_dly.axi_req.ar.burst;
  assign m_axi_arlock_o = dut_out_dly.axi_req.ar.lock;
  assign m_axi_arcache_o = dut_out_dly.axi_req.ar.cache;
  assign m_axi_arprot_o = dut_out_dly.axi_req.ar.prot;
  assign m_axi_arqos_o = dut_out_dly.axi_req.ar.qos;
  assign m_axi_arvalid_o = dut_out_dly.axi_req.ar_valid;
  assign m_axi_rready_o = dut_out_dly.axi_req.r_ready;

  // ---------------------------------------------------------------------------------------------
  // Register port: the test's accesses first, RING_WR polls in the gaps; one access at a time.
  // ---------------------------------------------------------------------------------------------
  logic                     go_q;
  logic                     test_pending_q;
  acg_pkg::reg_req_t        test_req_q;
  logic                     busy_q;
  logic                     busy_test_q;
  ring_idx_t                busy_ring_q;
  ring_idx_t                poll_next_q;
  logic              [15:0] wait_q;
  logic                     issue_test;
  logic                     issue_poll;
  logic                     poll_enabled;

  always_comb begin : reg_issue
    poll_enabled  = poll_en_i[poll_next_q];
    issue_test    = test_pending_q && !busy_q;
    issue_poll    = !test_pending_q && !busy_q && poll_enabled && (reg_go_i == go_q);
    reg_req_valid = issue_test || issue_poll;
    reg_req       = test_req_q;
    if (!issue_test) begin
      reg_req.addr  = RingWindow + RegAw'(poll_next_q) * RingStride + RingWrOffset;
      reg_req.write = 1'b0;
      reg_req.wdata = '0;
      reg_req.wstrb = 4'hF;
    end
  end

  always_ff @(posedge clk_core) begin : reg_port_state
    if (!rst_core_n) begin
      go_q           <= reg_go_i;
      test_pending_q <= 1'b0;
      busy_q         <= 1'b0;
      busy_test_q    <= 1'b0;
      busy_ring_q    <= '0;
      poll_next_q    <= '0;
      wait_q         <= '0;
    end else begin
      go_q <= reg_go_i;
      if (reg_go_i != go_q) begin
        test_pending_q <= 1'b1;
      end else if (issue_test) begin
        test_pending_q <= 1'b0;
      end
      if (reg_req_valid) begin
        busy_q      <= 1'b1;
        busy_test_q <= issue_test;
        busy_ring_q <= poll_next_q;
        wait_q      <= '0;
      end else if (reg_rsp_valid) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        wait_q <= wait_q + 16'd1;
      end
      // The poller moves to the next ring after each poll and past every disabled ring.
      if (issue_poll || (!test_pending_q && !busy_q && !poll_enabled)) begin
        poll_next_q <= (poll_next_q == ring_idx_t'(NumRings - 1)) ? '0 : poll_next_q + 1'b1;
      end
    end
  end

  // The request is taken from the test ports in the cycle the toggle is seen.
  always_ff @(posedge clk_core) begin : test_req_capture
    if (reg_go_i != go_q) begin
      test_req_q <= '{
        addr: reg_addr_i,
        write: reg_write_i,
        wdata: reg_wdata_i,
        wstrb: reg_wstrb_i
      };
    end
  end

  always @(posedge clk_core) begin : reg_answers
    if (rst_core_n && reg_rsp_valid && busy_q && busy_test_q) begin
      reg_done_count_o <= reg_done_count_o + 32'd1;
      reg_rdata_o      <= reg_rsp.rdata;
      reg_error_o      <= reg_rsp.error;
    end
    if (rst_core_n && reg_rsp_valid && busy_q && !busy_test_q) begin
      poll_wr_o[busy_ring_q] <= reg_rsp.rdata;
      if (reg_rsp.rdata != poll_wr_o[busy_ring_q]) begin
        poll_chg_count_o[busy_ring_q] <= poll_chg_count_o[busy_ring_q] + 32'd1;
        poll_chg_cycle_o[busy_ring_q] <= core_cycle_o;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Events (core clock)
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_evt
    always @(posedge clk_core) begin : count_ring_evt
      if (rst_core_n && evt_ring[r]) begin
        evt_ring_count_o[r] <= evt_ring_count_o[r] + 32'd1;
        evt_ring_cycle_o[r] <= core_cycle_o;
      end
    end
  end

  always @(posedge clk_core) begin : count_error_evt
    if (rst_core_n && evt_error) begin
      evt_error_count_o <= evt_error_count_o + 32'd1;
      evt_error_cycle_o <= core_cycle_o;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI4 transfer monitors (bus clock)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XferAw = 0;
  localparam int unsigned XferW = 1;
  localparam int unsigned XferB = 2;
  localparam int unsigned XferAr = 3;
  localparam int unsigned XferR = 4;

  logic [NumXfer-1:0] xfer_hs;

  assign xfer_hs[XferAw] = axi_req.aw_valid && axi_rsp.aw_ready;
  assign xfer_hs[XferW]  = axi_req.w_valid && axi_rsp.w_ready;
  assign xfer_hs[XferB]  = axi_rsp.b_valid && axi_req.b_ready;
  assign xfer_hs[XferAr] = axi_req.ar_valid && axi_rsp.ar_ready;
  assign xfer_hs[XferR]  = axi_rsp.r_valid && axi_req.r_ready;

  for (genvar x = 0; x < NumXfer; x++) begin : gen_xfer
    always @(posedge clk_bus) begin : count_xfer
      if (rst_bus_n && xfer_hs[x]) begin
        xfer_count_o[x] <= xfer_count_o[x] + 32'd1;
        xfer_cycle_o[x] <= bus_cycle_o;
      end
    end
  end

  // Payload copies of the last handshake of each channel, written with its count.
  always @(posedge clk_bus) begin : capture_payloads
    if (rst_bus_n && xfer_hs[XferAw]) begin
      aw_mon_o <= axi_req.aw;
    end
    if (rst_bus_n && xfer_hs[XferW]) begin
      w_last_mon_o <= axi_req.w.last;
      w_strb_mon_o <= axi_req.w.strb;
    end
    if (rst_bus_n && axi_req.w_valid && !axi_rsp.w_ready) begin
      w_stall_count_o <= w_stall_count_o + 32'd1;
    end
    if (rst_bus_n && xfer_hs[XferB]) begin
      b_mon_o <= axi_rsp.b;
    end
    if (rst_bus_n && xfer_hs[XferAr]) begin
      ar_mon_o <= axi_req.ar;
    end
    if (rst_bus_n && xfer_hs[XferR]) begin
      r_id_mon_o   <= axi_rsp.r.id;
      r_resp_mon_o <= axi_rsp.r.resp;
      r_last_mon_o <= axi_rsp.r.last;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_delay, (OutputDelayPs > 0) && (OutputDelayPs < 1000))

`ifdef ACG_ASSERTIONS_ENABLED
  // The register window answers every access exactly once, within the harness's bound.
  `ACG_ASSERT(tb_dma_reg_rsp_expected, reg_rsp_valid |-> busy_q, clk_core, rst_core_n)
  `ACG_ASSERT(tb_dma_reg_rsp_timely, busy_q |-> (wait_q < 16'(RegTimeoutCycles)), clk_core,
              rst_core_n)
`endif

endmodule
