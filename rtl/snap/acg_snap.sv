// Snapshot capture unit (doc/units/snap.rst): a window of one band buffer, from an absolute
// sample index or from the time-capture strobe, read through the buffer's snapshot read port
// and written into the snapshot ring as records of interleaved signed-byte samples.
// Function: acg_snap_regs decodes the register window 0x0D000; acg_snap_ctrl checks, resolves
// the start, requests the read bursts once their samples are written and drains them;
// acg_snap_pack packs the groups into records (header, data, trailer) and ends the snapshot at
// the first group the writer overtook, with markers for the lost samples.
// Latency: register answers two cycles after the request; ARM to the first burst request 6
// cycles (absolute mode, samples written); a data beat at the ring input the cycle after the
// handshake of its last group.
// Handshakes: read ports valid/ready per band (one shared request payload), the ring input
// valid/ready with registered valid and data; register window pulses; evt_error_o a pulse.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_snap #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type band_status_t = logic,
  parameter type sbuf_rd_req_t = logic,
  parameter type sbuf_rd_rsp_t = logic,
  parameter type rec_beat_t = logic,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,
  localparam int unsigned NB = Cfg.num_bands,
  localparam int unsigned NP = Cfg.num_ports
) (
  input  logic                               clk_i,            // core clock
  input  logic                               rst_ni,           // core reset
  // Bands and front-end status
  input  band_status_t         [NB-1:0]      band_status_i,    // write index, run
  input  logic                 [NB-1:0][1:0] band_port_i,      // source port
  input  logic                 [NB-1:0][5:0] band_decim_i,     // factor D
  input  logic                 [NP-1:0]      fe_captured_i,    // capture held
  input  acg_pkg::port_count_t [NP-1:0]      fe_capture_i,     // TIME_CAPTURE
  input  acg_pkg::port_count_t [NP-1:0]      fe_start_tag_i,   // START_TAG
  // Snapshot read port of each band buffer
  output logic                 [NB-1:0]      rd_req_valid_o,   // burst request
  input  logic                 [NB-1:0]      rd_req_ready_i,
  output sbuf_rd_req_t                       rd_req_o,         // shared payload
  input  logic                 [NB-1:0]      rd_rsp_valid_i,   // one group
  output logic                 [NB-1:0]      rd_rsp_ready_o,
  input  sbuf_rd_rsp_t         [NB-1:0]      rd_rsp_i,
  // Snapshot ring input of the DMA
  output logic                               snap_valid_o,     // a record beat
  input  logic                               snap_ready_i,
  output rec_beat_t                          snap_o,
  // Register window 0x0D000
  input  logic                               reg_req_valid_i,  // pulse
  input  reg_req_t                           reg_req_i,
  output logic                               reg_rsp_valid_o,  // pulse
  output reg_rsp_t                           reg_rsp_o,
  // Event and idle
  output logic                               evt_error_o,      // IRQ_STATUS[6]
  output logic                               idle_o            // not busy
);

  logic                              arm;
  acg_snap_pkg::snap_req_t           req;
  acg_snap_pkg::seq_t                seq;
  logic                              abort;
  logic                              busy;
  logic                              waiting;
  acg_pkg::sample_idx_t              first;
  logic                       [31:0] delivered;
  logic                              end_valid;
  acg_snap_pkg::snap_status_e        end_status;
  logic                              pack_start;
  logic                       [ 0:0] pack_band;
  acg_snap_pkg::seq_t                pack_seq;
  acg_pkg::sample_idx_t              pack_first;
  logic                       [31:0] pack_len;
  logic                              end_req;
  acg_snap_pkg::snap_status_e        end_req_status;
  logic                              pack_taken;
  logic                              pack_burst_end;
  logic                              pack_done;
  acg_snap_pkg::snap_status_e        pack_status;

  acg_snap_regs #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .arm_o          (arm),
    .req_o          (req),
    .seq_o          (seq),
    .abort_o        (abort),
    .busy_i         (busy),
    .waiting_i      (waiting),
    .first_i        (first),
    .delivered_i    (delivered),
    .end_valid_i    (end_valid),
    .end_status_i   (end_status),
    .evt_error_o    (evt_error_o)
  );

  acg_snap_ctrl #(
    .Cfg          (Cfg),
    .band_status_t(band_status_t),
    .sbuf_rd_req_t(sbuf_rd_req_t)
  ) u_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .arm_i           (arm),
    .req_i           (req),
    .seq_i           (seq),
    .abort_i         (abort),
    .busy_o          (busy),
    .waiting_o       (waiting),
    .first_o         (first),
    .end_valid_o     (end_valid),
    .end_status_o    (end_status),
    .band_status_i   (band_status_i),
    .band_port_i     (band_port_i),
    .band_decim_i    (band_decim_i),
    .fe_captured_i   (fe_captured_i),
    .fe_capture_i    (fe_capture_i),
    .fe_start_tag_i  (fe_start_tag_i),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rd_req_o        (rd_req_o),
    .pack_start_o    (pack_start),
    .pack_band_o     (pack_band),
    .pack_seq_o      (pack_seq),
    .pack_first_o    (pack_first),
    .pack_len_o      (pack_len),
    .end_req_o       (end_req),
    .end_req_status_o(end_req_status),
    .pack_taken_i    (pack_taken),
    .pack_burst_end_i(pack_burst_end),
    .pack_done_i     (pack_done),
    .pack_status_i   (pack_status)
  );

  acg_snap_pack #(
    .Cfg          (Cfg),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
    .rec_beat_t   (rec_beat_t)
  ) u_pack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (arm),
    .start_i       (pack_start),
    .band_i        (pack_band),
    .seq_i         (pack_seq),
    .first_i       (pack_first),
    .len_i         (pack_len),
    .end_req_i     (end_req),
    .end_status_i  (end_req_status),
    .taken_o       (pack_taken),
    .burst_end_o   (pack_burst_end),
    .done_o        (pack_done),
    .status_o      (pack_status),
    .delivered_o   (delivered),
    .rd_rsp_valid_i(rd_rsp_valid_i),
    .rd_rsp_ready_o(rd_rsp_ready_o),
    .rd_rsp_i      (rd_rsp_i),
    .snap_valid_o  (snap_valid_o),
    .snap_ready_i  (snap_ready_i),
    .snap_o        (snap_o)
  );

  assign idle_o = !busy;

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_req_type, $bits(sbuf_rd_req_t)
                   == acg_pkg::SampleIdxWidth + acg_pkg::SlotGroupsWidth + acg_pkg::SbufTagWidth)
  `ACG_ASSERT_INIT(check_status_type, $bits(band_status_t) == 1 + acg_pkg::SampleIdxWidth)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(snap_valid_known, !$isunknown(snap_valid_o), clk_i, rst_ni)
  // Ring input stability under back-pressure.
  `ACG_ASSERT(snap_held, snap_valid_o && !snap_ready_i |=> snap_valid_o && $stable(snap_o), clk_i,
              rst_ni)
  `ACG_ASSERT(rsp_ready_known, !$isunknown(rd_rsp_ready_o), clk_i, rst_ni)
`endif

endmodule
