// Integrator of the group-correlator acquisition unit (the unit specification, Microarchitecture):
// the Z stream of partial correlations in, the mixer bank and coherent read-modify-write
// (acg_acq_coh with acg_acq_mixer), the dump with amplitudes and non-coherent integration
// (acg_acq_dump), the peak list and floor (acg_acq_peaks) and the map records (acg_acq_maprec).
// Every dwell's parameters travel with its dump commands, so a dwell's last dumps may run while
// the next dwell's items arrive; commands, map records and results keep the dwell order.
// Latency: Z item to its coherent write 2 cycles; an interval's dump takes T P cycles plus
// about 11 (longer while the map or the peak list back-pressure); the final dump's last step
// to res_valid_o about 9 cycles (peak insertion, floor tree, last map beats).
// Handshakes: z_valid_i / z_ready_o (low for the copy interlock, a dwell's drain or a full
// command queue; the front end holds the item); mapb_* valid/ready; res_valid_o a one-cycle
// pulse with the result fields valid in that cycle, after the dwell's last map beat has left.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_back #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  // Record beat {data, last} as the core typedef macros declare it: `last` in bit 0.
  parameter type rec_beat_t = logic [acg_pkg::AxiDataWidth:0],
  localparam int unsigned NumSections = Cfg.gc_sections,
  localparam int unsigned ZWidth = acg_acq_pkg::zwidth(Cfg),
  localparam int unsigned AddrWidth = $clog2(Cfg.gc_taps),
  localparam int unsigned PeakCount = acg_acq_pkg::PeakCount
) (
  input  logic                                                      clk_i,          // core clock
  input  logic                                                      rst_ni,         // core reset
  // Z stream from the front end
  input  logic                                                      z_valid_i,      // item valid
  output logic                                                      z_ready_o,      // item taken
  input  logic                   [NumSections-1:0][1:0][ZWidth-1:0] z_i,            // [s][0] I, Q
  input  logic                   [  AddrWidth-1:0]                  z_addr_i,       // d
  input  logic                                                      z_first_i,      // dwell start
  input  acg_acq_pkg::acq_job_t                                     z_job_i,        // with first
  input  logic                                                      z_int_first_i,  // first block
  input  logic                                                      z_int_last_i,   // last block
  input  logic                                                      z_last_i,       // dwell end
  input  logic                                                      z_abort_i,      // dwell aborted
  // Results to the control, in dwell order
  output logic                                                      res_valid_o,    // pulse
  output logic                                                      res_aborted_o,  // no peaks
  output logic                   [            3:0]                  res_count_o,    // 0 .. 8
  output acg_acq_pkg::peak_rec_t [  PeakCount-1:0]                  res_peaks_o,    // largest 1st
  output logic                   [           31:0]                  res_floor_o,    // F
  // Map beats to the control
  output logic                                                      mapb_valid_o,   // beat valid
  input  logic                                                      mapb_ready_i,   // beat taken
  output rec_beat_t                                                 mapb_o,         // the beat
  // Status
  output logic                                                      idle_o          // nothing held
);

  import acg_acq_pkg::*;

  localparam int unsigned NumUnits = amp_units(Cfg);
  localparam int unsigned NumSteps = dump_steps(Cfg);
  localparam int unsigned StepWidth = (NumSteps > 1) ? $clog2(NumSteps) : 1;
  localparam int unsigned WordBits = 2 * CohWidth * NumSections * Cfg.doppler_bins;
  localparam int unsigned CmdDepth = 2;

  // One finished interval (or an aborted dwell) for the dump, with its dwell's parameters.
  typedef struct packed {
    logic                     copy;         // coherent copy to dump
    logic [CountWidth-1:0]    interval;     // q
    logic                     first;        // q = 0: N = a, no read
    logic                     last;         // the dwell's last interval: results follow
    logic                     aborted;      // the dwell ended early: result only
    acg_pkg::sample_idx_t     n0;           // dwell start (map header)
    logic [7:0]               tag;
    logic [CountWidth-1:0]    phase_count;
    logic [MapShiftWidth-1:0] map_shift;
    logic                     map_dump;
    logic                     bypass;
    logic [1:0]               groups;
    acq_rate_e                rate;
  } dump_cmd_t;

  // Commands
  logic                                                   cmd_valid;
  dump_cmd_t                                              cmd;
  logic                                                   cmd_pop;
  // Coherent copy access of the dump
  logic                                                   coh_rd_req;
  logic                                                   coh_rd_copy;
  logic      [AddrWidth-1:0]                              coh_rd_addr;
  logic                                                   coh_sel_copy;
  logic                                                   coh_sel_bank;
  logic      [ WordBits-1:0]                              coh_rd_data;
  logic                                                   copy_release;
  logic                                                   copy_release_idx;
  // Dump outputs
  dump_cmd_t                                              dump;
  logic                                                   dump_start;
  logic                                                   out_valid;
  logic                                                   out_fire;
  logic                                                   out_peaks;
  logic                                                   out_map;
  logic                                                   peaks_ready;
  logic                                                   map_ready;
  logic      [AddrWidth-1:0]                              out_addr;
  logic      [StepWidth-1:0]                              out_step;
  logic      [ NumUnits-1:0][NcohWidth-1:0]               out_amp;
  logic      [ NumUnits-1:0][          1:0][CohWidth-1:0] out_coh;
  logic                                                   dump_done;
  // Status
  logic                                                   coh_idle;
  logic                                                   dump_idle;
  logic                                                   peaks_idle;
  logic                                                   map_idle;
  logic      [          2:0]                              unused_dump;
  // Consumer handshakes of the dump's output step
  logic                                                   peaks_clear;
  logic                                                   peaks_valid;
  logic                                                   peaks_fire;
  logic                                                   map_valid;
  logic                                                   map_fire;
  logic      [         15:0]                              map_interval;

  // -------------------------------------------------------------------------------------------
  // Mixer bank and coherent integration
  // -------------------------------------------------------------------------------------------
  acg_acq_coh #(
    .Cfg       (Cfg),
    .dump_cmd_t(dump_cmd_t),
    .CmdDepth  (CmdDepth)
  ) u_coh (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .z_valid_i      (z_valid_i),
    .z_ready_o      (z_ready_o),
    .z_i            (z_i),
    .z_addr_i       (z_addr_i),
    .z_first_i      (z_first_i),
    .z_job_i        (z_job_i),
    .z_int_first_i  (z_int_first_i),
    .z_int_last_i   (z_int_last_i),
    .z_last_i       (z_last_i),
    .z_abort_i      (z_abort_i),
    .cmd_valid_o    (cmd_valid),
    .cmd_o          (cmd),
    .cmd_pop_i      (cmd_pop),
    .dump_rd_req_i  (coh_rd_req),
    .dump_rd_copy_i (coh_rd_copy),
    .dump_rd_addr_i (coh_rd_addr),
    .dump_sel_copy_i(coh_sel_copy),
    .dump_sel_bank_i(coh_sel_bank),
    .dump_rd_data_o (coh_rd_data),
    .release_i      (copy_release),
    .release_copy_i (copy_release_idx),
    .idle_o         (coh_idle)
  );

  // -------------------------------------------------------------------------------------------
  // Dump: amplitudes, non-coherent integration
  // -------------------------------------------------------------------------------------------
  acg_acq_dump #(
    .Cfg       (Cfg),
    .dump_cmd_t(dump_cmd_t),
    .CmdDepth  (CmdDepth)
  ) u_dump (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid_i   (cmd_valid),
    .cmd_i         (cmd),
    .cmd_pop_o     (cmd_pop),
    .coh_rd_req_o  (coh_rd_req),
    .coh_rd_copy_o (coh_rd_copy),
    .coh_rd_addr_o (coh_rd_addr),
    .coh_sel_copy_o(coh_sel_copy),
    .coh_sel_bank_o(coh_sel_bank),
    .coh_rd_data_i (coh_rd_data),
    .release_o     (copy_release),
    .release_copy_o(copy_release_idx),
    .dump_o        (dump),
    .start_o       (dump_start),
    .out_valid_o   (out_valid),
    .out_fire_o    (out_fire),
    .out_peaks_o   (out_peaks),
    .out_map_o     (out_map),
    .peaks_ready_i (peaks_ready),
    .map_ready_i   (map_ready),
    .out_addr_o    (out_addr),
    .out_step_o    (out_step),
    .out_amp_o     (out_amp),
    .out_coh_o     (out_coh),
    .peaks_idle_i  (peaks_idle),
    .map_idle_i    (map_idle),
    .done_o        (dump_done),
    .idle_o        (dump_idle)
  );

  // -------------------------------------------------------------------------------------------
  // Consumers of the dump's output step: the peak list is cleared when a dwell's last dump
  // starts; a bypass map record carries its interval, an amplitude map the final one
  // -------------------------------------------------------------------------------------------
  always_comb begin : consumer_handshake
    peaks_clear  = dump_start && dump.last;
    peaks_valid  = out_valid && out_peaks;
    peaks_fire   = out_fire && out_peaks;
    map_valid    = out_valid && out_map;
    map_fire     = out_fire && out_map;
    map_interval = dump.bypass ? dump.interval : MapIntervalFinal;
  end

  // -------------------------------------------------------------------------------------------
  // Peak list and noise floor of the final map
  // -------------------------------------------------------------------------------------------
  acg_acq_peaks #(
    .Cfg(Cfg)
  ) u_peaks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (peaks_clear),
    .phase_count_i(dump.phase_count),
    .groups_i     (dump.groups),
    .in_valid_i   (peaks_valid),
    .in_fire_i    (peaks_fire),
    .in_ready_o   (peaks_ready),
    .in_addr_i    (out_addr),
    .in_step_i    (out_step),
    .in_amp_i     (out_amp),
    .idle_o       (peaks_idle),
    .res_count_o  (res_count_o),
    .res_peaks_o  (res_peaks_o),
    .res_floor_o  (res_floor_o)
  );

  // -------------------------------------------------------------------------------------------
  // Map records: the final amplitudes (map_dump) or every interval's coherent values (bypass)
  // -------------------------------------------------------------------------------------------
  acg_acq_maprec #(
    .Cfg       (Cfg),
    .rec_beat_t(rec_beat_t)
  ) u_maprec (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .complex_i   (dump.bypass),
    .map_shift_i (dump.map_shift),
    .tag_i       (dump.tag),
    .interval_i  (map_interval),
    .n0_i        (dump.n0),
    .groups_i    (dump.groups),
    .rate_i      (dump.rate),
    .in_valid_i  (map_valid),
    .in_fire_i   (map_fire),
    .in_ready_o  (map_ready),
    .in_addr_i   (out_addr),
    .in_step_i   (out_step),
    .in_amp_i    (out_amp),
    .in_coh_i    (out_coh),
    .mapb_valid_o(mapb_valid_o),
    .mapb_ready_i(mapb_ready_i),
    .mapb_o      (mapb_o),
    .idle_o      (map_idle)
  );

  // -------------------------------------------------------------------------------------------
  // Result of a dwell: when its last dump (or its abort) has left every consumer
  // -------------------------------------------------------------------------------------------
  assign res_valid_o   = dump_done && dump.last;
  assign res_aborted_o = dump.aborted;
  assign idle_o        = coh_idle && dump_idle && peaks_idle && map_idle;

  // The copy, first-interval and map-dump fields are for the dump itself.
  assign unused_dump   = {dump.copy, dump.first, dump.map_dump};

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_beat_width, $bits(rec_beat_t) == BeatBits + 1)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(res_known, !$isunknown(res_valid_o), clk_i, rst_ni)
  `ACG_ASSERT(res_fields_known, res_valid_o |-> !$isunknown({res_aborted_o, res_count_o,
                                                             res_peaks_o, res_floor_o}), clk_i,
              rst_ni)
  `ACG_ASSERT(res_count_in_range, res_valid_o |-> res_count_o <= 4'(PeakCount), clk_i, rst_ni)
  `ACG_ASSERT(aborted_has_no_peaks, res_valid_o && res_aborted_o |-> res_count_o == '0, clk_i,
              rst_ni)
  `ACG_ASSERT(map_known, !$isunknown(mapb_valid_o), clk_i, rst_ni)
  `ACG_ASSERT(map_payload_known, mapb_valid_o |-> !$isunknown(mapb_o), clk_i, rst_ni)
  `ACG_ASSERT(map_valid_held, mapb_valid_o && !mapb_ready_i |=> mapb_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(map_beat_stable, mapb_valid_o && !mapb_ready_i |=> $stable(mapb_o), clk_i, rst_ni)
  // All of a dwell's map beats have left before its result.
  `ACG_ASSERT(map_before_result, res_valid_o |-> !mapb_valid_o, clk_i, rst_ni)
`endif

endmodule
