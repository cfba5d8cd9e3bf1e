// Correlation-map records of the acquisition integrator: B records per dump, record r holding
// addresses d = r T/B .. (r+1) T/B - 1 in dump order, a header beat (map_header_t) and then the
// values as one little-endian bit stream in 128-bit beats, `last` on each record's final beat.
// Values: the final map's amplitudes usat_16(N >> map_shift), 16 bits each (U / 8 beats per
// step), or in bypass the coherent values, sat_16(C_I >> map_shift) in bits [15:0] and Q in
// [31:16] of 32 bits each (U / 4 beats per step). The step stays in the dump's output register
// (the dump is frozen until in_fire_i), so no copy is kept here; each beat formats its eight
// 16-bit lanes from it (eight shared shifters and saturations), at the beat rate.
// Latency: a step presented in cycle c puts its first beat (or its record's header) into the
// output skid buffer at the edge after c; mapb_valid_o / mapb_o are registered.
// Back-pressure: in_ready_o is high once the presented step's last beat is taken (in that cycle
// or before); mapb_ready_i low therefore freezes the dump. idle_o: no beat held or half sent.
// Handshakes: in_valid_i presents a step until in_fire_i takes it (only while in_ready_o), its
// values stable meanwhile; mapb_* valid/ready, valid and payload held until ready.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_maprec #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  // Record beat {data, last} as the core typedef macros declare it: `last` in bit 0.
  parameter type rec_beat_t = logic [acg_pkg::AxiDataWidth:0],
  localparam int unsigned NumUnits = acg_acq_pkg::amp_units(Cfg),
  localparam int unsigned NumSteps = acg_acq_pkg::dump_steps(Cfg),
  localparam int unsigned AddrWidth = $clog2(Cfg.gc_taps),
  localparam int unsigned StepWidth = (NumSteps > 1) ? $clog2(NumSteps) : 1,
  localparam int unsigned CohWidth = acg_acq_pkg::CohWidth,
  localparam int unsigned NcohWidth = acg_acq_pkg::NcohWidth
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // core reset
  // Dump description, stable during a dump
  input logic complex_i,  // bypass map
  input logic [acg_acq_pkg::MapShiftWidth-1:0] map_shift_i,  // right shift
  input logic [7:0] tag_i,  // job tag
  input logic [15:0] interval_i,  // q or final
  input acg_pkg::sample_idx_t n0_i,  // dwell start
  input logic [1:0] groups_i,  // log2 G
  input acg_acq_pkg::acq_rate_e rate_i,  // rate code
  // Steps from the dump
  input logic in_valid_i,  // step presented
  input logic in_fire_i,  // step taken
  output logic in_ready_o,  // can take
  input logic [AddrWidth-1:0] in_addr_i,  // d
  input logic [StepWidth-1:0] in_step_i,  // p
  input logic [NumUnits-1:0][NcohWidth-1:0] in_amp_i,  // N
  input logic [NumUnits-1:0][1:0][CohWidth-1:0] in_coh_i,  // C, I first
  // Map beats
  output logic mapb_valid_o,  // beat valid
  input logic mapb_ready_i,  // beat taken
  output rec_beat_t mapb_o,  // the beat
  // Status
  output logic idle_o  // nothing held
);

  import acg_acq_pkg::*;

  localparam int unsigned BeatLanes = BeatBits / MapWidth;  // 8 lanes of 16 bits
  localparam int unsigned AmpBeats = NumUnits * MapWidth / BeatBits;
  localparam int unsigned CohBeats = 2 * AmpBeats;
  localparam int unsigned BeatIdxWidth = $clog2(CohBeats);
  localparam int unsigned RecAddrs = Cfg.gc_taps / Cfg.doppler_bins;  // addresses per record
  localparam int unsigned RecAddrWidth = $clog2(RecAddrs);
  localparam int unsigned LaneWidth = 32;
  localparam logic [15:0] ValueCount = 16'(Cfg.gc_sections * Cfg.gc_taps);
  localparam logic [StepWidth-1:0] StepLast = StepWidth'(NumSteps - 1);
  localparam logic signed [LaneWidth-1:0] SatMax = (1 <<< (MapWidth - 1)) - 1;

  typedef logic [BeatIdxWidth-1:0] beat_idx_t;
  typedef logic signed [LaneWidth-1:0] lane_t;

  // Step progress
  logic                                      rec_start;
  logic                                      rec_end;
  logic                                      need_hdr;
  logic                                      hdr_sent_d;
  logic                                      hdr_sent_q;
  logic                                      all_sent_d;
  logic                                      all_sent_q;
  beat_idx_t                                 beat_d;
  beat_idx_t                                 beat_q;
  beat_idx_t                                 beat_last;
  logic                                      step_last_beat;
  // Beat formatting
  lane_t       [BeatLanes-1:0]               lane_in;
  logic        [BeatLanes-1:0][MapWidth-1:0] lane_out;
  map_header_t                               header;
  logic        [ BeatBits-1:0]               beat_data;
  logic                                      beat_end;
  rec_beat_t                                 beat;
  logic                                      beat_valid;
  logic                                      beat_ready;
  logic                                      beat_fire;

  // -------------------------------------------------------------------------------------------
  // Step progress: the header (at a record start), then the value beats; all_sent_q once the
  // last beat is out while the step waits for the other consumer
  // -------------------------------------------------------------------------------------------
  always_comb begin : step_position
    rec_start = (in_addr_i[RecAddrWidth-1:0] == '0) && (in_step_i == '0);
    rec_end   = (in_addr_i[RecAddrWidth-1:0] == '1) && (in_step_i == StepLast);
    need_hdr  = rec_start && !hdr_sent_q;
  end

  assign beat_last      = complex_i ? beat_idx_t'(CohBeats - 1) : beat_idx_t'(AmpBeats - 1);
  assign beat_valid     = in_valid_i && !all_sent_q;
  assign beat_fire      = beat_valid && beat_ready;
  assign step_last_beat = !need_hdr && (beat_q == beat_last);
  assign in_ready_o     = all_sent_q || (beat_fire && step_last_beat);

  always_comb begin : step_state
    hdr_sent_d = hdr_sent_q;
    all_sent_d = all_sent_q;
    beat_d     = beat_q;
    if (beat_fire) begin
      if (need_hdr) begin
        hdr_sent_d = 1'b1;
      end else if (step_last_beat) begin
        all_sent_d = 1'b1;
      end else begin
        beat_d = beat_q + 1'b1;
      end
    end
    if (in_fire_i) begin
      hdr_sent_d = 1'b0;
      all_sent_d = 1'b0;
      beat_d     = '0;
    end
  end

  `ACG_FF(hdr_sent_q, hdr_sent_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(all_sent_q, all_sent_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(beat_q, beat_d, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Beat lanes: amplitude beat k holds values 8k .. 8k+7; complex beat k holds values
  // 4k .. 4k+3, lane 2v the I and lane 2v+1 the Q of value v
  // -------------------------------------------------------------------------------------------
  always_comb begin : beat_lanes
    for (int unsigned j = 0; j < BeatLanes; j++) begin
      lane_in[j] = '0;
      for (int unsigned k = 0; k < CohBeats; k++) begin
        if (32'(beat_q) == k) begin
          if (complex_i) begin
            lane_in[j] = lane_t'($signed(in_coh_i[k*(BeatLanes>>1)+(j>>1)][j&1]));
          end else if (k < AmpBeats) begin
            lane_in[j] = lane_t'(in_amp_i[k*BeatLanes+j]);
          end
        end
      end
    end
  end

  // usat_16(N >> shift) for amplitudes; sat_16(C >> shift), arithmetic, for coherent values.
  always_comb begin : lane_format
    for (int unsigned j = 0; j < BeatLanes; j++) begin
      lane_t shifted;
      if (complex_i) begin
        shifted = lane_in[j] >>> map_shift_i;
        if (shifted > SatMax) begin
          lane_out[j] = MapWidth'(SatMax);
        end else if (shifted < -SatMax) begin
          lane_out[j] = MapWidth'(-SatMax);
        end else begin
          lane_out[j] = MapWidth'(shifted);
        end
      end else begin
        shifted     = lane_in[j] >> map_shift_i;
        lane_out[j] = (shifted[LaneWidth-1:MapWidth] != '0) ? '1 : shifted[MapWidth-1:0];
      end
    end
  end

  always_comb begin : header_beat
    header           = '0;
    header.rate      = rate_i;
    header.groups    = groups_i;
    header.start_idx = n0_i;
    header.count     = ValueCount;
    header.interval  = interval_i;
    header.fmt       = complex_i ? MapFmtComplex : MapFmtAmplitude;
    header.index     = 8'(in_addr_i >> RecAddrWidth);
    header.tag       = tag_i;
    header.rec_type  = acg_pkg::RecCorrMap;
  end

  always_comb begin : beat_out
    beat_data = need_hdr ? BeatBits'(header) : BeatBits'(lane_out);
    beat_end  = rec_end && step_last_beat;
    beat      = rec_beat_t'({beat_data, beat_end});
  end

  acg_skid_buf #(
    .data_t(rec_beat_t)
  ) u_out_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(beat_valid),
    .ready_o(beat_ready),
    .data_i (beat),
    .valid_o(mapb_valid_o),
    .ready_i(mapb_ready_i),
    .data_o (mapb_o)
  );

  assign idle_o = !mapb_valid_o && beat_ready && !hdr_sent_q && !all_sent_q && (beat_q == '0);

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_units, (NumUnits % BeatLanes) == 0)
  `ACG_ASSERT_INIT(check_beat_width, $bits(rec_beat_t) == BeatBits + 1)
  `ACG_ASSERT_INIT(check_records, (RecAddrs >= 2) && (Cfg.doppler_bins <= 256))

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(control_known, !$isunknown({in_valid_i, in_fire_i, mapb_ready_i}), clk_i, rst_ni)
  `ACG_ASSERT(fire_when_ready, in_fire_i |-> in_ready_o, clk_i, rst_ni)
  `ACG_ASSERT(map_valid_held, mapb_valid_o && !mapb_ready_i |=> mapb_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(map_beat_stable, mapb_valid_o && !mapb_ready_i |=> $stable(mapb_o), clk_i, rst_ni)
  `ACG_ASSERT(beat_in_range, in_valid_i |-> beat_q <= beat_last, clk_i, rst_ni)
  `ACG_ASSERT(fire_only_presented, in_fire_i |-> in_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(step_held, in_valid_i && !in_fire_i |=> in_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(step_stable, in_valid_i && !in_fire_i |=> $stable({in_addr_i, in_step_i, in_amp_i,
                                                                 in_coh_i}), clk_i, rst_ni)
  `ACG_ASSERT(beat_held, beat_valid && !beat_ready |=> beat_valid && $stable(beat), clk_i, rst_ni)
  `ACG_COVER(cover_map_stall, mapb_valid_o && !mapb_ready_i, clk_i, rst_ni)
`endif

endmodule
