// Snapshot packer (doc/units/snap.rst, "Record framing and packing", "What is written for lost
// samples"): groups of the snapshot's band into data beats of eight interleaved signed-byte
// samples, records of a header, up to 254 data beats and a trailer, onto the snapshot ring.
// Function: a record's header is sent when its first group is at the input (announcing
// min(2032, samples left)) or, once the snapshot has ended, announcing 0. The first group that
// is not SbufOk, or end_req_i, ends the snapshot: the record is completed to its announced
// length with marker samples (I = Q = -128), its trailer has last set, and no record follows.
// Groups of other bands, and every group while no snapshot runs or after it ended, are taken and
// dropped. done_o pulses once the final trailer has left the output buffer.
// Latency: a data beat at the ring input the cycle after the handshake of its last group (the
// skid buffer's output register); header and trailer take one output cycle each.
// Handshakes: read responses valid/ready per band; snap valid/ready through acg_skid_buf
// (registered valid, data and ready); start_i, end_req_i, clear_i and the outputs are pulses.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_snap_pack #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type sbuf_rd_rsp_t = logic,
  parameter type rec_beat_t = logic,
  localparam int unsigned NB = Cfg.num_bands
) (
  input  logic                                clk_i,           // core clock
  input  logic                                rst_ni,          // core reset
  // Control
  input  logic                                clear_i,         // ARM: delivered := 0
  input  logic                                start_i,         // records start (pulse)
  input  logic                       [   0:0] band_i,          // with start_i
  input  acg_snap_pkg::seq_t                  seq_i,
  input  acg_pkg::sample_idx_t                first_i,         // n0
  input  logic                       [  31:0] len_i,           // samples
  input  logic                                end_req_i,       // end now (pulse)
  input  acg_snap_pkg::snap_status_e          end_status_i,    // abort or band stop
  output logic                                taken_o,         // a group was taken
  output logic                                burst_end_o,     // a last group taken
  output logic                                done_o,          // final trailer left
  output acg_snap_pkg::snap_status_e          status_o,        // with done_o
  output logic                       [  31:0] delivered_o,     // SNAP_DELIVERED
  // Read responses of the snapshot port of each band
  input  logic                       [NB-1:0] rd_rsp_valid_i,
  output logic                       [NB-1:0] rd_rsp_ready_o,
  input  sbuf_rd_rsp_t               [NB-1:0] rd_rsp_i,
  // Snapshot ring input
  output logic                                snap_valid_o,    // a record beat
  input  logic                                snap_ready_i,
  output rec_beat_t                           snap_o
);

  import acg_snap_pkg::*;

  localparam int unsigned L = Cfg.lane_samples;
  localparam int unsigned B = Cfg.sbuf_comp_bits;
  localparam int unsigned Gpb = BeatSamples / L;  // groups per data beat
  localparam int unsigned GWidth = (Gpb > 1) ? $clog2(Gpb) : 1;
  localparam int unsigned SegBits = L * 2 * ByteBits;  // one group in a data beat

  typedef acg_pkg::sample_idx_t sample_idx_t;
  typedef logic [SegBits-1:0] seg_t;
  typedef logic [GWidth-1:0] gidx_t;

  // Record states
  typedef enum logic [2:0] {
    PkIdle    = 3'd0,  // no snapshot
    PkHeader  = 3'd1,  // header of the next record owed
    PkData    = 3'd2,  // data beats of the record
    PkFill    = 3'd3,  // marker beats up to the announced length after the end
    PkTrailer = 3'd4,  // trailer owed
    PkFlush   = 3'd5   // final trailer sent, waiting for it to leave
  } pk_state_e;

  pk_state_e state_d;
  pk_state_e state_q;
  logic [0:0] band_q;
  seq_t seq_q;
  logic ended_d;
  logic ended_q;  // the snapshot has ended
  snap_status_e estat_d;
  snap_status_e estat_q;  // how
  snap_status_e fstat_d;
  snap_status_e fstat_q;  // status of the final trailer
  logic [31:0] left_d;
  logic [31:0] left_q;  // samples not yet announced
  sample_idx_t rfirst_d;
  sample_idx_t rfirst_q;  // first index of the record
  logic [RecIdxWidth-1:0] ridx_d;
  logic [RecIdxWidth-1:0] ridx_q;
  logic [AnnWidth-1:0] ann;
  logic [RecBeatWidth-1:0] beats_d;
  logic [RecBeatWidth-1:0] beats_q;  // data beats of the record still to send
  logic [AnnWidth-1:0] rdeliv_d;
  logic [AnnWidth-1:0] rdeliv_q;  // samples delivered in the record
  logic [31:0] total_d;
  logic [31:0] total_q;  // samples delivered in the snapshot
  sample_idx_t next_d;
  sample_idx_t next_q;  // index after the last delivered sample
  gidx_t gidx_d;
  gidx_t gidx_q;  // groups of the current data beat held
  seg_t [Gpb-1:0] held_q;  // those groups, converted
  // Input
  logic grp_valid;
  sbuf_rd_rsp_t grp;
  logic grp_ok;
  logic [acg_pkg::SbufTagWidth-1:0] unused_tag;  // tags: the unit runs one snapshot
  seg_t grp_seg;
  logic [L*2*B-1:0] grp_bits;  // the group's samples, Q low and I high per sample
  logic signed [B-1:0] comp_i[L];
  logic signed [B-1:0] comp_q[L];
  logic drop;
  logic take;
  logic hs_sel;
  logic hold_load;
  // Output
  logic out_ready;
  logic out_valid;
  rec_beat_t out_beat;
  logic emit_hdr;
  logic emit_data;  // a beat of held groups, grp_seg and markers
  logic use_grp;  // with emit_data: the group taken ends the beat
  logic emit_trl;
  logic trl_last;
  logic [GWidth:0] emit_groups;  // delivered groups in the emitted data beat
  snap_header_t hdr;
  snap_trailer_t trl;
  logic [BeatBits-1:0] data_beat;

  // -------------------------------------------------------------------------------------------
  // Input: the snapshot's band; sample conversion (sign extension to bytes, I low, Q high)
  // -------------------------------------------------------------------------------------------
  always_comb begin : input_select
    grp_valid = 1'b0;
    grp       = rd_rsp_i[0];
    for (int unsigned b = 0; b < NB; b++) begin
      if (32'(band_q) == b) begin
        grp_valid = rd_rsp_valid_i[b];
        grp       = rd_rsp_i[b];
      end
    end
    grp_ok = grp.status == acg_pkg::SbufOk;
    unused_tag = grp.tag;
    grp_bits = grp.group;
    for (int unsigned k = 0; k < L; k++) begin
      comp_q[k]          = grp_bits[2*B*k+:B];
      comp_i[k]          = grp_bits[2*B*k+B+:B];
      grp_seg[16*k+:8]   = ByteBits'(comp_i[k]);
      grp_seg[16*k+8+:8] = ByteBits'(comp_q[k]);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Record sequence
  // -------------------------------------------------------------------------------------------
  always_comb begin : record_next
    state_d   = state_q;
    take      = 1'b0;
    emit_hdr  = 1'b0;
    emit_data = 1'b0;
    use_grp   = 1'b0;
    emit_trl  = 1'b0;
    hold_load = 1'b0;
    ended_d   = ended_q;
    estat_d   = estat_q;
    fstat_d   = fstat_q;
    left_d    = left_q;
    rfirst_d  = rfirst_q;
    ridx_d    = ridx_q;
    beats_d   = beats_q;
    rdeliv_d  = rdeliv_q;
    next_d    = next_q;
    gidx_d    = gidx_q;
    ann       = (left_q >= RecSamples) ? AnnWidth'(RecSamples) : left_q[AnnWidth-1:0];
    trl_last  = ended_q || (left_q == '0);
    done_o    = 1'b0;
    case (state_q)
      PkIdle: begin
        if (start_i) begin
          state_d  = PkHeader;
          ended_d  = 1'b0;
          left_d   = len_i;
          rfirst_d = first_i;
          next_d   = first_i;
          ridx_d   = '0;
          gidx_d   = '0;
        end
      end
      PkHeader: begin
        if (!ended_q && grp_valid && !grp_ok) begin
          // The record's first group is lost: the snapshot ends, the header announces 0.
          take    = 1'b1;
          ended_d = 1'b1;
          estat_d = (grp.status == acg_pkg::SbufOverrun) ? SnapOverrun : SnapBandStopped;
        end else if (out_ready && (ended_q || grp_valid)) begin
          emit_hdr = 1'b1;
          rdeliv_d = '0;
          if (ended_q) begin
            beats_d = '0;
            state_d = PkTrailer;
          end else begin
            beats_d = RecBeatWidth'(ann >> 3);
            left_d  = left_q - 32'(ann);
            state_d = PkData;
          end
        end
      end
      PkData: begin
        if (ended_q) begin
          // Close the beat that holds delivered groups, then markers up to the length.
          if (gidx_q == '0) begin
            state_d = PkFill;
          end else if (out_ready) begin
            emit_data = 1'b1;
          end
        end else if (grp_valid && out_ready) begin
          take = 1'b1;
          if (!grp_ok) begin
            ended_d = 1'b1;
            estat_d = (grp.status == acg_pkg::SbufOverrun) ? SnapOverrun : SnapBandStopped;
            if (gidx_q == '0) begin
              state_d = PkFill;
            end else begin
              emit_data = 1'b1;
            end
          end else if (32'(gidx_q) == Gpb - 1) begin
            emit_data = 1'b1;
            use_grp   = 1'b1;
          end else begin
            hold_load = 1'b1;
            gidx_d    = gidx_q + gidx_t'(1);
          end
        end
      end
      PkFill: begin
        if (out_ready) begin
          emit_data = 1'b1;
        end
      end
      PkTrailer: begin
        if (out_ready) begin
          emit_trl = 1'b1;
          fstat_d  = ended_q ? estat_q : SnapOk;
          if (trl_last) begin
            state_d = PkFlush;
          end else begin
            state_d  = PkHeader;
            rfirst_d = rfirst_q + sample_idx_t'(RecSamples);
            ridx_d   = ridx_q + 1'b1;
          end
        end
      end
      PkFlush: begin
        if (!snap_valid_o) begin
          done_o  = 1'b1;
          state_d = PkIdle;
        end
      end
      default: begin
        state_d = PkIdle;
      end
    endcase
    // A data beat: delivered groups counted, the record's beats counted down.
    emit_groups = '0;
    if (emit_data) begin
      emit_groups = (GWidth + 1)'(gidx_q) + (GWidth + 1)'(use_grp);
      beats_d = beats_q - RecBeatWidth'(1);
      rdeliv_d = rdeliv_q + AnnWidth'(32'(emit_groups) * L);
      next_d = next_q + sample_idx_t'(32'(emit_groups) * L);
      gidx_d = '0;
      state_d     = (beats_q == RecBeatWidth'(1)) ? PkTrailer : ((ended_q || ended_d) ? PkFill
                                                                                  : PkData);
    end
    // The controller's end (abort, band stop) while the snapshot runs.
    if (end_req_i && !ended_q && !ended_d && (state_q != PkIdle) && (state_q != PkFlush)) begin
      ended_d = 1'b1;
      estat_d = end_status_i;
    end
  end

  always_comb begin : delivered_count
    total_d = total_q;
    if (clear_i) begin
      total_d = '0;
    end else if (emit_data) begin
      total_d = total_q + 32'(emit_groups) * L;
    end
  end

  `ACG_FF(state_q, state_d, PkIdle, clk_i, rst_ni)
  `ACG_FF(ended_q, ended_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(total_q, total_d, '0, clk_i, rst_ni)
  `ACG_FF(gidx_q, gidx_d, '0, clk_i, rst_ni)
  `ACG_FF(beats_q, beats_d, '0, clk_i, rst_ni)
  `ACG_FF(left_q, left_d, '0, clk_i, rst_ni)
  `ACG_FFLNR(band_q, band_i, start_i && (state_q == PkIdle), clk_i)
  `ACG_FFLNR(seq_q, seq_i, start_i && (state_q == PkIdle), clk_i)
  `ACG_FFNR(estat_q, estat_d, clk_i)
  `ACG_FFNR(fstat_q, fstat_d, clk_i)
  `ACG_FFNR(rfirst_q, rfirst_d, clk_i)
  `ACG_FFNR(ridx_q, ridx_d, clk_i)
  `ACG_FFNR(rdeliv_q, rdeliv_d, clk_i)
  `ACG_FFNR(next_q, next_d, clk_i)
  for (genvar g = 0; g < Gpb; g++) begin : gen_held
    `ACG_FFLNR(held_q[g], grp_seg, hold_load && (32'(gidx_q) == g), clk_i)
  end

  // Responses of the snapshot's band are taken when used or dropped; others always dropped.
  always_comb begin : input_ready
    drop   = (state_q == PkIdle) || (state_q == PkFlush) || ended_q;
    hs_sel = grp_valid && (drop || take);
    for (int unsigned b = 0; b < NB; b++) begin
      rd_rsp_ready_o[b] = (32'(band_q) == b) ? (drop || take) : 1'b1;
    end
    taken_o     = hs_sel;
    burst_end_o = hs_sel && grp.last;
  end

  // -------------------------------------------------------------------------------------------
  // Output beats: header, data (held groups, the group taken, markers), trailer
  // -------------------------------------------------------------------------------------------
  always_comb begin : beat_build
    hdr           = '0;
    hdr.rec_type  = acg_pkg::RecSnapshot;
    hdr.band      = 8'(band_q);
    hdr.seq       = seq_q;
    hdr.comp_bits = 4'(B);
    hdr.fmt       = FmtInt8;
    hdr.rec_idx   = ridx_q;
    hdr.first     = rfirst_q;
    hdr.announced = ended_q ? '0 : ann;
    trl           = '0;
    trl.status    = ended_q ? estat_q : SnapOk;
    trl.last      = trl_last;
    trl.delivered = rdeliv_q;
    trl.total     = total_q;
    trl.next_idx  = next_q;
    trl.seq       = seq_q;
    for (int unsigned g = 0; g < Gpb; g++) begin
      if (g < 32'(gidx_q)) begin
        data_beat[g*SegBits+:SegBits] = held_q[g];
      end else if ((g == 32'(gidx_q)) && use_grp) begin
        data_beat[g*SegBits+:SegBits] = grp_seg;
      end else begin
        data_beat[g*SegBits+:SegBits] = {(SegBits / ByteBits) {LostMarker}};
      end
    end
    out_valid     = emit_hdr || emit_data || emit_trl;
    out_beat      = '0;
    out_beat.last = emit_trl;
    if (emit_hdr) begin
      out_beat.data = hdr;
    end else if (emit_trl) begin
      out_beat.data = trl;
    end else begin
      out_beat.data = data_beat;
    end
    status_o    = fstat_q;
    delivered_o = total_q;
  end

  acg_skid_buf #(
    .data_t(rec_beat_t)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid),
    .ready_o(out_ready),
    .data_i (out_beat),
    .valid_o(snap_valid_o),
    .ready_i(snap_ready_i),
    .data_o (snap_o)
  );

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_group, (L <= BeatSamples) && (BeatSamples % L == 0) && (Gpb <= 2))
  `ACG_ASSERT_INIT(check_beat, (BeatSamples * 2 * ByteBits == BeatBits) && ($bits(rec_beat_t)
                   == BeatBits + 1))
  `ACG_ASSERT_INIT(check_layouts, ($bits(snap_header_t) == BeatBits) && ($bits(snap_trailer_t)
                   == BeatBits))
  `ACG_ASSERT_INIT(check_comp, B + 1 <= ByteBits)
  `ACG_ASSERT_INIT(check_slot, RecSlotBeats <= 256)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({start_i, end_req_i, clear_i, rd_rsp_valid_i}), clk_i,
              rst_ni)
  `ACG_ASSERT(start_when_idle, start_i |-> (state_q == PkIdle), clk_i, rst_ni)
  `ACG_ASSERT(emit_one_kind, $onehot0({emit_hdr, emit_data, emit_trl}), clk_i, rst_ni)
  `ACG_ASSERT(emit_when_ready, out_valid |-> out_ready, clk_i, rst_ni)
  `ACG_ASSERT(beats_bound, 32'(beats_q) <= RecBeatsMax, clk_i, rst_ni)
  `ACG_ASSERT(data_beats_owed, emit_data |-> (beats_q != '0), clk_i, rst_ni)
  // A marker beat or a beat closed with markers comes only after the snapshot ended.
  `ACG_ASSERT(markers_after_end, emit_data && !use_grp |-> ended_q || ended_d, clk_i, rst_ni)
  `ACG_ASSERT(take_only_ok_in_data, take && grp_ok |-> (state_q == PkData), clk_i, rst_ni)
  // The trailer comes at its announced place: the data beats since the header equal A / 8.
  logic [RecBeatWidth-1:0] chk_ann_q;
  logic [RecBeatWidth-1:0] chk_sent_q;
  `ACG_FFLNR(chk_ann_q, emit_hdr ? RecBeatWidth'(hdr.announced >> 3) : chk_ann_q, emit_hdr, clk_i)
  `ACG_FF(chk_sent_q, emit_hdr ? '0 : (chk_sent_q + RecBeatWidth'(emit_data)), '0, clk_i, rst_ni)
  `ACG_ASSERT(trailer_at_announced, emit_trl |-> (chk_sent_q == chk_ann_q), clk_i, rst_ni)
  // Samples taken from the port while running equal the samples packed into data beats.
  logic [31:0] chk_taken_q;
  `ACG_FF(chk_taken_q, start_i ? '0 : (chk_taken_q + ((take && grp_ok) ? L : 0)), '0, clk_i, rst_ni)
  `ACG_ASSERT(taken_equals_packed,
              (state_q == PkTrailer) |-> (chk_taken_q == total_q + 32'(gidx_q) * L), clk_i, rst_ni)
`endif

endmodule
