// Acquisition record output: the job-done records of the job sequencer and the integrator's
// correlation-map records merged onto the correlation-map ring port, whole records never
// interleaved.
//
// Function: at a record boundary the merge chooses the waiting job-done record first, else
// the integrator's next map record, and then passes that record's beats until its last one:
// job beat k is rec_beats_i[k] (k = 0 .. JobRecBeats - 1, last on the final one); map beats
// pass unchanged until `last`. The choice takes one cycle at each record boundary. A job-done
// record is complete (rec_done_o) when its last beat has been taken by map_ready_i; map beats
// may follow it meanwhile, but the same record is never sent twice.
// Order: the integrator hands over all map beats of a dwell before its result, and the
// sequencer offers a job's record only after the result of its last dwell, so every job-done
// record leaves after its job's map records.
// Latency: one cycle from the choice to the first beat in the output register (acg_skid_buf:
// registered valid, data and ready). Handshakes: rec_valid_i held with rec_beats_i stable until
// rec_done_o; mapb and map valid/ready.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_rec #(
  parameter type rec_beat_t = logic,  // record beat: data, last
  localparam int unsigned JobBeats = acg_acq_pkg::JobRecBeats
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Job-done record from the job sequencer
  input logic rec_valid_i,  // a record waits, held until rec_done_o
  input logic [JobBeats-1:0][acg_acq_pkg::BeatBits-1:0] rec_beats_i,  // its beats, stable
  output logic rec_done_o,  // its last beat was taken by the ring (pulse)
  // Map records from the integrator
  input logic mapb_valid_i,  // a map beat
  output logic mapb_ready_o,
  input rec_beat_t mapb_i,
  // Correlation-map ring port
  output logic map_valid_o,  // a record beat
  input logic map_ready_i,
  output rec_beat_t map_o,
  // Status
  output logic idle_o  // no record being sent or waiting in the output
);

  localparam int unsigned BeatIdxWidth = $clog2(JobBeats);

  // A beat in the output stage, marked when it ends a job-done record.
  typedef struct packed {
    logic      job_last;
    rec_beat_t beat;
  } out_beat_t;

  // Merge sequence.
  typedef enum logic [1:0] {
    MergeIdle = 2'd0,  // record boundary: choose the next record
    MergeJob  = 2'd1,  // job-done record beats
    MergeMap  = 2'd2   // map record beats until last
  } merge_state_e;

  merge_state_e                    state_d;
  merge_state_e                    state_q;
  logic         [BeatIdxWidth-1:0] beat_d;
  logic         [BeatIdxWidth-1:0] beat_q;
  logic                            sent_d;
  logic                            sent_q;
  logic                            in_valid;
  logic                            in_ready;
  out_beat_t                       in_beat;
  out_beat_t                       out_beat;
  logic                            job_pending;
  logic                            in_hs;
  logic                            out_hs;

  // The record in sent_q has all its beats in the output stage and is not done yet.
  assign job_pending = rec_valid_i && !sent_q;
  assign in_hs       = in_valid && in_ready;

  always_comb begin : merge_beat
    in_valid = 1'b0;
    in_beat  = '0;
    case (state_q)
      MergeJob: begin
        in_valid          = 1'b1;
        in_beat.beat.data = rec_beats_i[beat_q];
        in_beat.beat.last = (32'(beat_q) == JobBeats - 1);
        in_beat.job_last  = (32'(beat_q) == JobBeats - 1);
      end
      MergeMap: begin
        in_valid     = mapb_valid_i;
        in_beat.beat = mapb_i;
      end
      default: ;
    endcase
  end

  assign mapb_ready_o = (state_q == MergeMap) && in_ready;

  always_comb begin : merge_sequence
    state_d = state_q;
    beat_d  = beat_q;
    sent_d  = sent_q;
    case (state_q)
      MergeIdle: begin
        beat_d = '0;
        if (job_pending) begin
          state_d = MergeJob;
        end else if (mapb_valid_i) begin
          state_d = MergeMap;
        end
      end
      MergeJob: begin
        if (in_hs) begin
          beat_d = beat_q + 1'b1;
          if (in_beat.beat.last) begin
            state_d = MergeIdle;
            sent_d  = 1'b1;
          end
        end
      end
      MergeMap: begin
        if (in_hs && in_beat.beat.last) begin
          state_d = MergeIdle;
        end
      end
      default: state_d = MergeIdle;
    endcase
    if (rec_done_o) begin
      sent_d = 1'b0;
    end
  end

  `ACG_FF(state_q, state_d, MergeIdle, clk_i, rst_ni)
  `ACG_FF(beat_q, beat_d, '0, clk_i, rst_ni)
  `ACG_FF(sent_q, sent_d, 1'b0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------------------------
  acg_skid_buf #(
    .data_t(out_beat_t)
  ) i_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_valid),
    .ready_o(in_ready),
    .data_i (in_beat),
    .valid_o(map_valid_o),
    .ready_i(map_ready_i),
    .data_o (out_beat)
  );

  assign map_o      = out_beat.beat;
  assign out_hs     = map_valid_o && map_ready_i;
  assign rec_done_o = out_hs && out_beat.job_last;
  assign idle_o     = (state_q == MergeIdle) && !sent_q && !map_valid_o && !mapb_valid_i;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_beat_width, $bits(rec_beat_t) == acg_acq_pkg::BeatBits + 1)
  `ACG_ASSERT_INIT(check_job_beats, JobBeats >= 2)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(ctrl_known, !$isunknown({rec_valid_i, mapb_valid_i, map_ready_i}), clk_i, rst_ni)
  `ACG_ASSUME(rec_held, rec_valid_i && !rec_done_o |=> rec_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(rec_stable, rec_valid_i && !rec_done_o |=> $stable(rec_beats_i), clk_i, rst_ni)
  // The sequencer withdraws a record once it is done; it is never sent twice.
  `ACG_ASSUME(rec_dropped_after_done, rec_done_o |=> !rec_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(mapb_held, mapb_valid_i && !mapb_ready_o |=> mapb_valid_i, clk_i, rst_ni)
  `ACG_ASSUME(mapb_stable, mapb_valid_i && !mapb_ready_o |=> $stable(mapb_i), clk_i, rst_ni)
  `ACG_ASSERT(map_held, map_valid_o && !map_ready_i |=> map_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(map_stable, map_valid_o && !map_ready_i |=> $stable(map_o), clk_i, rst_ni)
  `ACG_ASSERT(done_with_record, rec_done_o |-> rec_valid_i && sent_q, clk_i, rst_ni)
  `ACG_ASSERT(state_legal, state_q inside {MergeIdle, MergeJob, MergeMap}, clk_i, rst_ni)
  // Whole records: while a record is being sent no beat of the other source is taken.
  `ACG_ASSERT(no_interleave_map, (state_q == MergeJob) |-> !mapb_ready_o, clk_i, rst_ni)
  `ACG_COVER(cover_job_then_map, rec_done_o && mapb_valid_i, clk_i, rst_ni)
  `ACG_COVER(cover_backpressure, map_valid_o && !map_ready_i, clk_i, rst_ni)
`endif

endmodule
