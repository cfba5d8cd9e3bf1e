// Unit harness of acg_frontend: the sample clocks and the core clock generated here, reset
// synchronizers as acg_top has them, one RF playback per port (acg_tb_rf_player), and the
// configuration, clear, status and band-writer ports of the front end as harness ports.
//
// Clocks (plusargs of acg_tb_clk_gen, ps): rf<p>_period_ps (12219), core_period_ps (2444).
// core_hold_i stops the core clock low (taken while it is low), to fill the port FIFOs.
// Resets: rst_core_ni and rf_rst_ni[p] are raw; each is synchronized to its clock here.
// Handshakes: none on the harness ports; the band write stream is never back-pressured.
`include "acg/assertions.svh"
`include "acg/acg_types.svh"

module acg_tb_frontend #(
  parameter  acg_pkg::acg_cfg_t Cfg       = acg_pkg::AcgCfgDefault,
  parameter  int unsigned       PlayDepth = 1 << 20,
  localparam int unsigned       NumPorts  = Cfg.num_ports,
  localparam int unsigned       NumBands  = Cfg.num_bands,
  localparam int unsigned       PortBits  = Cfg.port_sample_bits,
  localparam int unsigned       WordBits  = 2 * Cfg.sbuf_comp_bits * acg_pkg::SbufWordSamples
) (
  // ---- Clocks (generated here) --------------------------------------------------------------
  output logic clk_core_o,  // core clock
  output logic [NumPorts-1:0] rf_clk_o,  // sample clock per port
  // ---- Resets and controls (test) -----------------------------------------------------------
  input logic rst_core_ni,  // core reset, raw
  input logic [NumPorts-1:0] rf_rst_ni,  // sample resets, raw
  input logic test_mode_i,  // DFT mode
  input logic core_hold_i,  // stop the core clock
  input logic time_capture_i,  // timebase capture strobe
  // ---- RF playback (test) -------------------------------------------------------------------
  input logic [NumPorts-1:0] play_load_i,  // toggle: reload the file
  input logic [NumPorts-1:0] play_start_i,  // rising: restart, high: play
  input logic [NumPorts-1:0][31:0] play_entries_i,  // entries to play per port
  output logic [NumPorts-1:0][31:0] play_count_o,  // entries played per port
  output logic [NumPorts-1:0] play_done_o,  // every entry played
  // ---- Front-end configuration and status (core clock) --------------------------------------
  input acg_pkg::fe_cfg_t [NumPorts-1:0] fe_cfg_i,  // FE_CFG per port
  input acg_pkg::fe_clr_t [NumPorts-1:0] fe_clr_i,  // clear pulses, hold level
  output acg_pkg::fe_stat_t [NumPorts-1:0] fe_stat_o,  // status per port
  input acg_pkg::band_ctrl_t [NumBands-1:0] band_ctrl_i,  // BAND_CTRL per band
  output acg_pkg::band_evt_t [NumBands-1:0] band_evt_o,  // running, refused, overflow
  output logic [NumBands-1:0][5:0] band_decim_o,  // factor D of a running band
  // ---- Band write streams (core clock) ------------------------------------------------------
  output logic [NumBands-1:0] band_wr_valid_o,  // one word per valid
  output logic [NumBands-1:0] band_wr_sos_o,  // first word after a start
  output logic [NumBands-1:0][WordBits-1:0] band_wr_word_o  // sbuf_word_t
);

  `ACG_TYPEDEF_CORE(Cfg)

  logic                                    clk_core_free;
  logic                                    core_hold_q;
  logic                                    rst_core_n;
  logic       [NumPorts-1:0]               rst_rf_n;
  logic       [NumPorts-1:0]               rf_valid;
  logic       [NumPorts-1:0][PortBits-1:0] rf_i;
  logic       [NumPorts-1:0][PortBits-1:0] rf_q;
  sbuf_word_t [NumBands-1:0]               band_wr_word;

  // ---------------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------------
  acg_tb_clk_gen #(
    .Name    ("core"),
    .PeriodPs(2444)
  ) u_clk_core (
    .clk_o(clk_core_free)
  );

  // The hold is taken while the free clock is low, so the gated clock has only whole pulses.
  always_latch begin : core_clock_hold
    if (!clk_core_free) begin
      core_hold_q = core_hold_i;
    end
  end

  assign clk_core_o = clk_core_free && !core_hold_q;

  acg_rst_sync u_rst_sync_core (
    .clk_i      (clk_core_o),
    .rst_ni     (rst_core_ni),
    .test_mode_i(test_mode_i),
    .rst_no     (rst_core_n)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    acg_tb_clk_gen #(
      .Name    ($sformatf("rf%0d", p)),
      .PeriodPs(12219)
    ) u_clk_rf (
      .clk_o(rf_clk_o[p])
    );

    acg_rst_sync u_rst_sync_rf (
      .clk_i      (rf_clk_o[p]),
      .rst_ni     (rf_rst_ni[p]),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_rf_n[p])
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

    acg_rfport_checker #(
      .PortBits(PortBits)
    ) u_rfport_checker (
      .clk_i  (rf_clk_o[p]),
      .rst_ni (rf_rst_ni[p]),
      .valid_i(rf_valid[p]),
      .i_i    (rf_i[p]),
      .q_i    (rf_q[p])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------------------------
  acg_frontend #(
    .Cfg        (Cfg),
    .sbuf_word_t(sbuf_word_t),
    .fe_word_t  (fe_word_t)
  ) u_frontend (
    .clk_core_i     (clk_core_o),
    .rst_core_ni    (rst_core_n),
    .rf_clk_i       (rf_clk_o),
    .rf_rst_ni      (rst_rf_n),
    .test_mode_i    (test_mode_i),
    .rf_valid_i     (rf_valid),
    .rf_i_i         (rf_i),
    .rf_q_i         (rf_q),
    .time_capture_i (time_capture_i),
    .fe_cfg_i       (fe_cfg_i),
    .fe_clr_i       (fe_clr_i),
    .fe_stat_o      (fe_stat_o),
    .band_ctrl_i    (band_ctrl_i),
    // Quiesce stop of power control: not driven by the unit's tests.
    .quiesce_stop_i (1'b0),
    .band_evt_o     (band_evt_o),
    .band_decim_o   (band_decim_o),
    .band_wr_valid_o(band_wr_valid_o),
    .band_wr_sos_o  (band_wr_sos_o),
    .band_wr_word_o (band_wr_word)
  );

  assign band_wr_word_o = band_wr_word;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))

endmodule
