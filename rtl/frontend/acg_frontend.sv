// Front-end conditioner: the sample-clock conditioners of every RF port, their crossings into
// the core clock, band control and the band writers (doc/units/frontend.rst).
//
// Per port p (rf_clk_i[p] domain): acg_fe_port; core -> sample: the run message through an
// acg_cdc_bundle; sample -> core: the sample words through a 16-word acg_fifo_async, the status
// snapshot and the completed histogram bank through one acg_cdc_bundle each; acg_fe_port_stat
// keeps the port's status registers in the core domain; a pair of acg_cdc_clear halves reports
// a reset of the port to the core (port_rst). Core domain: acg_fe_ctrl (band enable, refusal,
// stop, run messages, stop on a port reset) and one acg_fe_band_wr per band. test_mode_i goes
// to every crossing (clear handshakes bypassed in scan).
// Latency: a word reaches the band buffer write port 6 sample cycles (acg_fe_port) plus 4 to 5
// core cycles (FIFO crossing, band writer) after the pin sample that completes it.
// Handshakes: the band write port is a one-cycle valid with no back-pressure, at most one word
// per core cycle. FIFOs of ports that feed no running band are drained and their words
// discarded.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_frontend #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type sbuf_word_t = logic,
  parameter type fe_word_t = logic,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBands = Cfg.num_bands,
  localparam int unsigned RfBits = Cfg.port_sample_bits
) (
  // Clocks and resets
  input logic clk_core_i,  // core clock
  input logic rst_core_ni,  // core reset, synchronized
  input logic [NumPorts-1:0] rf_clk_i,  // sample clock per port
  input logic [NumPorts-1:0] rf_rst_ni,  // sample reset, synchronized
  input logic test_mode_i,  // scan mode: crossing clear handshakes bypassed (static)
  // RF pins (rf_clk_i[p])
  input logic [NumPorts-1:0] rf_valid_i,  // sample enable
  input logic [NumPorts-1:0][RfBits-1:0] rf_i_i,  // I, sign/magnitude
  input logic [NumPorts-1:0][RfBits-1:0] rf_q_i,  // Q, sign/magnitude
  // SoC timebase (asynchronous)
  input logic time_capture_i,  // capture strobe
  // Registers (core clock)
  input acg_pkg::fe_cfg_t [NumPorts-1:0] fe_cfg_i,  // FE_CFG, applied at enable
  input acg_pkg::fe_clr_t [NumPorts-1:0] fe_clr_i,  // W1C pulses, histogram hold
  output acg_pkg::fe_stat_t [NumPorts-1:0] fe_stat_o,  // port status
  input acg_pkg::band_ctrl_t [NumBands-1:0] band_ctrl_i,  // BAND_CTRL
  input logic quiesce_stop_i,  // pulse: stop every running band (accepted quiesce)
  output acg_pkg::band_evt_t [NumBands-1:0] band_evt_o,  // running level and events
  output logic [NumBands-1:0][5:0] band_decim_o,  // decimation factor D
  // Band buffer write ports (core clock)
  output logic [NumBands-1:0] band_wr_valid_o,  // one word per pulse
  output logic [NumBands-1:0] band_wr_sos_o,  // first word after a start
  output sbuf_word_t [NumBands-1:0] band_wr_word_o  // eight samples
);

  localparam int unsigned FifoDepth = acg_fe_pkg::FifoDepth;

  // Core side of the crossings
  logic                      [NumPorts-1:0]      msg_valid;
  logic                      [NumPorts-1:0]      msg_ready;
  acg_fe_pkg::fe_port_msg_t  [NumPorts-1:0]      msg;
  logic                      [NumPorts-1:0]      snap_valid_core;
  acg_fe_pkg::fe_port_snap_t [NumPorts-1:0]      snap_core;
  acg_fe_pkg::fe_hist_bank_t [NumPorts-1:0]      hist_core;
  logic                      [NumPorts-1:0]      ovf_evt;
  logic                      [NumPorts-1:0]      fifo_valid_core;
  logic                      [NumPorts-1:0]      fifo_ready_core;
  fe_word_t                  [NumPorts-1:0]      fifo_data_core;
  // Band control
  logic                      [NumBands-1:0]      band_run;
  logic                      [NumBands-1:0][1:0] band_port;
  logic                      [NumBands-1:0]      band_armed;
  logic                      [NumBands-1:0]      band_wr_ready;
  logic                      [NumPorts-1:0]      port_rst;  // one-cycle: the port was reset

  // -------------------------------------------------------------------------------------------
  // Per port: conditioner, crossings and status
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic                      msg_valid_rf;
    acg_fe_pkg::fe_port_msg_t  msg_rf;
    logic                      fifo_valid_rf;
    logic                      fifo_ready_rf;
    fe_word_t                  fifo_data_rf;
    logic                      snap_valid_rf;
    logic                      snap_ready_rf;
    acg_fe_pkg::fe_port_snap_t snap_rf;
    logic                      hist_valid_rf;
    logic                      hist_ready_rf;
    acg_fe_pkg::fe_hist_bank_t hist_rf;
    logic                      hist_valid_core;
    // Port reset report: a clear handshake between the port's and the core's domains.
    logic                      rst_rf_req_async;
    logic                      rst_rf_ack_async;
    logic                      rst_core_req_async;
    logic                      rst_core_ack_async;
    logic                      port_rst_seen;
    logic                      port_rst_seen_q;
    logic                      unused_rst_rf_clear;
    logic                      unused_rst_rf_link;
    logic                      unused_rst_core_link;
    // Clears of the three bundles, not used: the core learns of a port reset from the pair below.
    logic                      unused_msg_src_clear;
    logic                      unused_msg_dst_clear;
    logic                      unused_snap_src_clear;
    logic                      unused_snap_dst_clear;
    logic                      unused_hist_src_clear;
    logic                      unused_hist_dst_clear;

    acg_cdc_bundle #(
      .data_t(acg_fe_pkg::fe_port_msg_t),
      .Stages(2)
    ) u_msg_cdc (
      .src_clk_i  (clk_core_i),
      .src_rst_ni (rst_core_ni),
      .src_valid_i(msg_valid[p]),
      .src_ready_o(msg_ready[p]),
      .src_data_i (msg[p]),
      .src_clear_o(unused_msg_src_clear),
      .dst_clk_i  (rf_clk_i[p]),
      .dst_rst_ni (rf_rst_ni[p]),
      .dst_valid_o(msg_valid_rf),
      .dst_data_o (msg_rf),
      .dst_clear_o(unused_msg_dst_clear),
      .test_mode_i(test_mode_i)
    );

    acg_fe_port #(
      .Cfg        (Cfg),
      .sbuf_word_t(sbuf_word_t),
      .fe_word_t  (fe_word_t)
    ) u_port (
      .clk_i         (rf_clk_i[p]),
      .rst_ni        (rf_rst_ni[p]),
      .rf_valid_i    (rf_valid_i[p]),
      .rf_i_i        (rf_i_i[p]),
      .rf_q_i        (rf_q_i[p]),
      .time_capture_i(time_capture_i),
      .hist_hold_i   (fe_clr_i[p].hist_hold),
      .msg_valid_i   (msg_valid_rf),
      .msg_i         (msg_rf),
      .fifo_valid_o  (fifo_valid_rf),
      .fifo_ready_i  (fifo_ready_rf),
      .fifo_data_o   (fifo_data_rf),
      .snap_valid_o  (snap_valid_rf),
      .snap_ready_i  (snap_ready_rf),
      .snap_o        (snap_rf),
      .hist_valid_o  (hist_valid_rf),
      .hist_ready_i  (hist_ready_rf),
      .hist_o        (hist_rf)
    );

    acg_fifo_async #(
      .data_t(fe_word_t),
      .Depth (FifoDepth),
      .Stages(2)
    ) u_fifo (
      .src_clk_i  (rf_clk_i[p]),
      .src_rst_ni (rf_rst_ni[p]),
      .src_valid_i(fifo_valid_rf),
      .src_ready_o(fifo_ready_rf),
      .src_data_i (fifo_data_rf),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(fifo_valid_core[p]),
      .dst_ready_i(fifo_ready_core[p]),
      .dst_data_o (fifo_data_core[p]),
      .test_mode_i(test_mode_i)
    );

    acg_cdc_bundle #(
      .data_t(acg_fe_pkg::fe_port_snap_t),
      .Stages(2)
    ) u_snap_cdc (
      .src_clk_i  (rf_clk_i[p]),
      .src_rst_ni (rf_rst_ni[p]),
      .src_valid_i(snap_valid_rf),
      .src_ready_o(snap_ready_rf),
      .src_data_i (snap_rf),
      .src_clear_o(unused_snap_src_clear),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(snap_valid_core[p]),
      .dst_data_o (snap_core[p]),
      .dst_clear_o(unused_snap_dst_clear),
      .test_mode_i(test_mode_i)
    );

    acg_cdc_bundle #(
      .data_t(acg_fe_pkg::fe_hist_bank_t),
      .Stages(2)
    ) u_hist_cdc (
      .src_clk_i  (rf_clk_i[p]),
      .src_rst_ni (rf_rst_ni[p]),
      .src_valid_i(hist_valid_rf),
      .src_ready_o(hist_ready_rf),
      .src_data_i (hist_rf),
      .src_clear_o(unused_hist_src_clear),
      .dst_clk_i  (clk_core_i),
      .dst_rst_ni (rst_core_ni),
      .dst_valid_o(hist_valid_core),
      .dst_data_o (hist_core[p]),
      .dst_clear_o(unused_hist_dst_clear),
      .test_mode_i(test_mode_i)
    );

    // The core-side half sees the port's request from its reset until the port side has seen
    // the acknowledge: one rising edge per port reset (resets during one handshake merge).
    acg_cdc_clear #(
      .Stages(2)
    ) u_rst_rf (
      .clk_i      (rf_clk_i[p]),
      .rst_ni     (rf_rst_ni[p]),
      .test_mode_i(test_mode_i),
      .req_async_o(rst_rf_req_async),
      .ack_async_o(rst_rf_ack_async),
      .req_async_i(rst_core_req_async),
      .ack_async_i(rst_core_ack_async),
      .clear_o    (unused_rst_rf_clear),
      .link_o     (unused_rst_rf_link)
    );

    acg_cdc_clear #(
      .Stages(2)
    ) u_rst_core (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_core_ni),
      .test_mode_i(test_mode_i),
      .req_async_o(rst_core_req_async),
      .ack_async_o(rst_core_ack_async),
      .req_async_i(rst_rf_req_async),
      .ack_async_i(rst_rf_ack_async),
      .clear_o    (port_rst_seen),
      .link_o     (unused_rst_core_link)
    );

    `ACG_FF(port_rst_seen_q, port_rst_seen, 1'b0, clk_core_i, rst_core_ni)

    assign port_rst[p] = port_rst_seen && !port_rst_seen_q;

    acg_fe_port_stat #(
      .Cfg(Cfg)
    ) u_stat (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .snap_valid_i(snap_valid_core[p]),
      .snap_i      (snap_core[p]),
      .hist_valid_i(hist_valid_core),
      .hist_i      (hist_core[p]),
      .ovf_evt_i   (ovf_evt[p]),
      .clr_i       (fe_clr_i[p]),
      .stat_o      (fe_stat_o[p])
    );
  end

  // -------------------------------------------------------------------------------------------
  // Band control
  // -------------------------------------------------------------------------------------------
  acg_fe_ctrl #(
    .Cfg(Cfg)
  ) u_ctrl (
    .clk_i         (clk_core_i),
    .rst_ni        (rst_core_ni),
    .fe_cfg_i      (fe_cfg_i),
    .band_ctrl_i   (band_ctrl_i),
    .quiesce_stop_i(quiesce_stop_i),
    .band_evt_o    (band_evt_o),
    .band_decim_o  (band_decim_o),
    .band_run_o    (band_run),
    .band_port_o   (band_port),
    .band_armed_o  (band_armed),
    .msg_valid_o   (msg_valid),
    .msg_ready_i   (msg_ready),
    .msg_o         (msg),
    .snap_valid_i  (snap_valid_core),
    .snap_i        (snap_core),
    .ovf_evt_o     (ovf_evt),
    .port_rst_i    (port_rst)
  );

  // -------------------------------------------------------------------------------------------
  // Band writers; a FIFO that feeds no running band is drained
  // -------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBands; b++) begin : gen_band
    acg_fe_band_wr #(
      .Cfg        (Cfg),
      .sbuf_word_t(sbuf_word_t),
      .fe_word_t  (fe_word_t)
    ) u_band_wr (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .run_i       (band_run[b]),
      .port_i      (band_port[b]),
      .armed_i     (band_armed[b]),
      .fifo_valid_i(fifo_valid_core),
      .fifo_data_i (fifo_data_core),
      .ready_o     (band_wr_ready[b]),
      .wr_valid_o  (band_wr_valid_o[b]),
      .wr_sos_o    (band_wr_sos_o[b]),
      .wr_word_o   (band_wr_word_o[b])
    );
  end

  always_comb begin : fifo_drain
    for (int unsigned p = 0; p < NumPorts; p++) begin
      fifo_ready_core[p] = 1'b1;
      for (int unsigned b = 0; b < NumBands; b++) begin
        if (band_run[b] && (32'(band_port[b]) == p)) begin
          fifo_ready_core[p] = band_wr_ready[b];
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_fe_word, $bits(fe_word_t) == $bits(sbuf_word_t) + 1)
  `ACG_ASSERT_INIT(check_word, $bits(sbuf_word_t)
                   == acg_pkg::SbufWordSamples * 2 * Cfg.sbuf_comp_bits)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  for (genvar b = 0; b < NumBands; b++) begin : gen_band_checks
    // A word is written only for a band that ran when the word was taken; the buffer ignores
    // the one that arrives in the cycle after a stop.
    `ACG_ASSERT(write_only_running, band_wr_valid_o[b] |-> $past(band_run[b]), clk_core_i,
                rst_core_ni)
  end
`endif

endmodule
