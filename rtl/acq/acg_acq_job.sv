// One job context of the acquisition job sequencer: the descriptor, the job's state from its
// dispatch to its job-done record, the results of its dwells, its cycle counts and its record
// beats (the acquisition unit's specification, sections Confirmation and handover, Job queue:
// Job completion and Statuses).
// States: Free -> Check -> Checked -> (handover: Size) -> Load -> LoadWait -> Ready -> Det ->
// DetEval -> (handover and detected: ConfReady -> Conf -> ConfEval -> HoReq -> HoWait) ->
// Record -> Free. A refused descriptor, an invalid start, a failed read, an aborted dwell, no
// detection or no confirmation go to Record at once with their status. A dwell is complete
// when both its completion (done_i) and its result (res_i) have come, in either order.
// Decisions use the shared product unit: N = ncoh ncnc for n1 = n0 + A N T (Size), and thr F
// for 16 N >= thr F (DetEval, ConfEval). The product comes with mul_done_i; the 48-bit compare
// and n1 are registered then, and the state acts in the next cycle.
// Resources: the code-RAM buffer take_buf_i is the job's from its dispatch while hold_buf_o
// (until its last dwell has left the front end, or its detection is decided without one).
// Cycles: job cycles start at take_cycles_i and count while owner_i; MAC cycles count the
// job's Z items; need_o and zpend_o tell the sequencer whether the job can own the
// correlator. conf_age_o counts the cycles since the job was confirmed (for ACQ_HO_LATENCY).
// Latency: every event acts at the end of its cycle; rec_beats_o and the job_* outputs are
// combinational from the context's registers. Handshakes: the *_req_o levels hold until their
// *_ready_i / *_done_i; all event inputs are one-cycle pulses routed to this context.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_job #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NG = acg_acq_pkg::CodeDescMax,
  localparam int unsigned NP = acg_acq_pkg::PeakCount,
  localparam int unsigned RecBeats = acg_acq_pkg::JobRecBeats
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Dispatch and checks
  input logic take_i,  // a descriptor is dispatched into this context
  input acg_acq_pkg::job_desc_t desc_i,  // the descriptor's fields
  input logic take_buf_i,  // with take_i: the code-RAM buffer the job takes
  input logic [31:0] take_cycles_i,  // with take_i: its job cycles so far
  input logic check_accept_i,  // check result of this context's descriptor, valid in Checked
  input acg_acq_pkg::acq_status_e check_status_i,
  input acg_pkg::sample_idx_t check_n0_i,
  output acg_acq_pkg::job_desc_t desc_o,  // the descriptor held
  output logic free_o,  // no job
  output logic check_o,  // the descriptor is at the checks (state Check)
  // Code buffer and correlator ownership
  output logic hold_buf_o,  // the job holds its code-RAM buffer
  output logic buf_o,  // which one
  input logic owner_i,  // this cycle is one of the job's cycles
  output logic need_o,  // the job waits for the correlator or for its detection decision
  output logic pre_issue_o,  // the detection dwell is not yet issued (checks to Ready)
  output logic zpend_o,  // a dwell of the job is issued and its last Z item not yet taken
  // Product unit
  output logic mul_req_o,  // a product is needed, held until mul_done_i
  output logic [15:0] mul_a_o,  // its operands
  output logic [31:0] mul_b_o,
  input logic mul_done_i,  // the product for this context is on mul_p_i (pulse)
  input logic [47:0] mul_p_i,  // a b
  // Code load
  output logic load_req_o,  // the code load is requested
  input logic load_ready_i,  // taken
  output logic load_wait_o,  // the load runs
  input logic load_done_i,  // the load ended (pulse)
  input logic load_error_i,  // with load_done_i: a memory-code read failed
  // Dwells
  output logic ready_o,  // the detection dwell waits for its turn
  output logic conf_ready_o,  // the confirmation dwell waits
  output logic ho_undecided_o,  // a handover job's detection dwell is issued, not decided
  output logic handover_o,  // the job asks for a handover
  output acg_acq_pkg::acq_job_t job_o,  // the dwell to issue next
  input logic run_hs_i,  // the front end took this context's dwell
  input logic done_i,  // the dwell's completion (pulse), with:
  input acg_acq_pkg::dwell_status_e run_status_i,
  input logic [NG-1:0][acg_pkg::CodeChipWidth-1:0] run_rho_chip_i,
  input logic [NG-1:0][acg_pkg::CodeFracWidth-1:0] run_rho_frac_i,
  input logic [NG-1:0] run_wrap_found_i,
  input logic [NG-1:0][31:0] run_wrap_m_i,
  input logic [NG-1:0][acg_pkg::CodeChipWidth-1:0] run_wrap_chip_i,
  input logic [NG-1:0][acg_pkg::CodeFracWidth-1:0] run_wrap_frac_i,
  input logic res_i,  // the dwell's result (pulse), with:
  input logic res_aborted_i,
  input logic [3:0] res_count_i,
  input acg_acq_pkg::peak_rec_t [NP-1:0] res_peaks_i,
  input logic [31:0] res_floor_i,
  input logic zitem_i,  // a Z item with data of this context's dwell
  input logic zend_i,  // the last Z item of this context's dwell
  // Handover
  output logic ho_req_o,  // the handover is requested
  input logic ho_req_ready_i,  // taken
  output logic ho_wait_o,  // the handover runs
  input logic ho_done_i,  // it ended (pulse), with:
  input acg_acq_pkg::acq_status_e ho_status_i,
  input logic [15:0] ho_chan_i,
  input acg_pkg::sample_idx_t ho_start_idx_i,
  output acg_pkg::sample_idx_t ho_n1_o,  // request fields
  output logic [15:0] ho_hyp_o,
  output logic [7:0] ho_bin_o,
  output logic [31:0] ho_wrap_m_o,
  output logic [acg_pkg::CodeChipWidth-1:0] ho_wrap_chip_o,
  output logic [acg_pkg::CodeFracWidth-1:0] ho_wrap_frac_o,
  output acg_acq_pkg::job_code_t ho_code_o,
  output logic [31:0] ho_conf_age_o,  // cycles since the confirmation, saturating
  // Job-done record
  output logic rec_req_o,  // the record waits
  input logic rec_done_i,  // it was sent (pulse)
  output logic [RecBeats-1:0][acg_acq_pkg::BeatBits-1:0] rec_beats_o,
  output logic [7:0] job_tag_o,  // record fields for the register window
  output acg_acq_pkg::acq_status_e job_status_o,
  output logic [15:0] job_chan_o,
  output logic [31:0] job_cycles_o,
  output logic [31:0] job_mac_o,
  output logic job_refused_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned LogT = $clog2(Cfg.gc_taps);
  localparam int unsigned HypTol = 2;  // |h1 - h0| of a confirmation
  localparam int unsigned BinTol = 1;  // |b1 - b0|
  localparam int unsigned CodeIdxWidth = $clog2(NG);
  localparam int unsigned ProdWidth = 48;  // 16 N and thr F, both exact

  // Job state.
  typedef enum logic [3:0] {
    CtxFree      = 4'd0,   // no job
    CtxCheck     = 4'd1,   // descriptor at the checks
    CtxChecked   = 4'd2,   // check result available: refuse or go on
    CtxSize      = 4'd3,   // handover job: N = ncoh ncnc and n1 on the product unit
    CtxLoad      = 4'd4,   // code load requested
    CtxLoadWait  = 4'd5,   // code load running
    CtxReady     = 4'd6,   // codes loaded: the detection dwell waits for its turn
    CtxDet       = 4'd7,   // detection dwell in flight
    CtxDetEval   = 4'd8,   // detection product
    CtxConfReady = 4'd9,   // confirmation dwell waits for the correlator
    CtxConf      = 4'd10,  // confirmation dwell in flight
    CtxConfEval  = 4'd11,  // confirmation product
    CtxHoReq     = 4'd12,  // handover requested
    CtxHoWait    = 4'd13,  // handover running
    CtxRecord    = 4'd14   // job-done record offered
  } ctx_state_e;

  // A peak as kept: the reserved half of the peak record is not stored.
  typedef struct packed {
    logic [NcohWidth-1:0] amp;
    logic [7:0]           code;
    logic [7:0]           bin;
    logic [15:0]          hyp;
  } peak_t;

  // Confirmation peak against the detection peak: same code, hypothesis within HypTol, bin
  // within BinTol.
  // |h1 - h0| <= HypTol as 0 <= h1 + HypTol - h0 <= 2 HypTol: one three-input add, no negation.
  function automatic logic conf_match(logic [7:0] code1, logic [15:0] h1, logic [7:0] b1,
                                      logic [7:0] code0, logic [15:0] h0, logic [7:0] b0);
    logic [17:0] dh;
    logic [ 9:0] db;
    dh = {2'b0, h1} + 18'(HypTol) - {2'b0, h0};
    db = {2'b0, b1} + 10'(BinTol) - {2'b0, b0};
    return (code1 == code0) && !dh[17] && (dh <= 18'(2 * HypTol)) && !db[9]
        && (db <= 10'(2 * BinTol));
  endfunction

  ctx_state_e                                           state_d;
  ctx_state_e                                           state_q;
  acq_status_e                                          status_d;
  acq_status_e                                          status_q;
  job_desc_t                                            desc_q;
  sample_idx_t                                          n0_q;
  sample_idx_t                                          n1_q;
  logic                                                 n0_ok_d;
  logic                                                 n0_ok_q;
  logic                                                 ran_d;
  logic                                                 ran_q;
  logic                                                 done_seen_d;
  logic                                                 done_seen_q;
  logic                                                 res_seen_d;
  logic                                                 res_seen_q;
  logic                                                 aborted_d;
  logic                                                 aborted_q;
  dwell_status_e                                        dwell_status_q;
  logic                                                 peaks_ok_d;
  logic                                                 peaks_ok_q;
  logic                                                 det_ok_d;
  logic                                                 det_ok_q;
  logic                                                 det_hit_d;
  logic                                                 det_hit_q;
  logic          [              3:0]                    det_count_q;
  logic                                                 prod_ready_q;
  logic                                                 thr_hit_d;
  logic                                                 thr_hit_q;
  sample_idx_t                                          n1_d;
  logic                                                 ho_ok_d;
  logic                                                 conf_has_d;
  logic                                                 conf_match_d;
  logic          [             31:0]                    conf_age_d;
  logic          [             31:0]                    conf_age_q;
  peak_t         [           NP-1:0]                    det_peaks_q;
  logic          [             31:0]                    det_floor_q;
  logic          [           NG-1:0][CodeChipWidth-1:0] rho_chip_q;
  logic          [           NG-1:0][CodeFracWidth-1:0] rho_frac_q;
  logic                                                 conf_ok_d;
  logic                                                 conf_ok_q;
  logic                                                 conf_has_q;
  logic                                                 conf_match_q;
  logic                                                 confirmed_d;
  logic                                                 confirmed_q;
  peak_t                                                conf_peak_q;
  logic          [             31:0]                    conf_floor_q;
  logic                                                 wrap_found_q;
  logic          [             31:0]                    wrap_m_q;
  logic          [CodeChipWidth-1:0]                    wrap_chip_q;
  logic          [CodeFracWidth-1:0]                    wrap_frac_q;
  logic                                                 ho_ok_q;
  logic          [             15:0]                    ho_chan_q;
  sample_idx_t                                          ho_start_q;
  logic                                                 buf_q;
  logic                                                 hold_buf;
  logic                                                 zpend_d;
  logic                                                 zpend_q;
  logic          [             31:0]                    job_cnt_d;
  logic          [             31:0]                    job_cnt_q;
  logic          [             31:0]                    mac_cnt_d;
  logic          [             31:0]                    mac_cnt_q;
  peak_t         [           NP-1:0]                    res_peaks;
  logic                                                 in_det;
  logic                                                 in_conf;
  logic                                                 dwell_end;
  logic          [ CodeIdxWidth-1:0]                    det_code;

  assign in_det   = (state_q == CtxDet);
  assign in_conf  = (state_q == CtxConf);
  assign det_code = det_peaks_q[0].code[CodeIdxWidth-1:0];

  always_comb begin : result_peaks
    for (int unsigned k = 0; k < NP; k++) begin
      res_peaks[k].amp  = res_peaks_i[k].amp;
      res_peaks[k].code = res_peaks_i[k].code;
      res_peaks[k].bin  = res_peaks_i[k].bin;
      res_peaks[k].hyp  = res_peaks_i[k].hyp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------------------------
  always_comb begin : job_state
    state_d = state_q;
    status_d = status_q;
    n0_ok_d = n0_ok_q;
    ran_d = ran_q || (run_hs_i && (state_q == CtxReady));
    done_seen_d = done_seen_q || done_i;
    res_seen_d = res_seen_q || res_i;
    aborted_d = aborted_q || (done_i && (run_status_i != DwellOk)) || (res_i && res_aborted_i);
    det_ok_d = det_ok_q;
    peaks_ok_d = peaks_ok_q;
    det_hit_d = det_hit_q;
    conf_ok_d = conf_ok_q;
    confirmed_d = confirmed_q;
    dwell_end = done_seen_q && res_seen_q;
    if (run_hs_i) begin
      done_seen_d = 1'b0;
      res_seen_d  = 1'b0;
      aborted_d   = 1'b0;
    end
    case (state_q)
      CtxFree: begin
        if (take_i) begin
          state_d     = CtxCheck;
          status_d    = AcqDone;
          n0_ok_d     = 1'b0;
          ran_d       = 1'b0;
          det_ok_d    = 1'b0;
          peaks_ok_d  = 1'b0;
          det_hit_d   = 1'b0;
          conf_ok_d   = 1'b0;
          confirmed_d = 1'b0;
        end
      end
      CtxCheck: state_d = CtxChecked;
      CtxChecked: begin
        if (!check_accept_i) begin
          state_d  = CtxRecord;
          status_d = check_status_i;
        end else begin
          state_d = desc_q.b0.handover ? CtxSize : CtxLoad;
          n0_ok_d = 1'b1;
        end
      end
      CtxSize: begin
        if (prod_ready_q) begin
          state_d = CtxLoad;
        end
      end
      CtxLoad: begin
        if (load_ready_i) begin
          state_d = CtxLoadWait;
        end
      end
      CtxLoadWait: begin
        if (load_done_i) begin
          state_d  = load_error_i ? CtxRecord : CtxReady;
          status_d = load_error_i ? AcqReadError : AcqDone;
        end
      end
      CtxReady: begin
        if (run_hs_i) begin
          state_d = CtxDet;
        end
      end
      CtxDet, CtxConf: begin
        if (dwell_end) begin
          if (aborted_q) begin
            // An aborted dwell, detection or confirmation, leaves the job without peaks.
            state_d    = CtxRecord;
            status_d   = (dwell_status_q == DwellBandStopped) ? AcqBandStopped : AcqOverrun;
            peaks_ok_d = 1'b0;
          end else if (in_det) begin
            det_ok_d = 1'b1;
            peaks_ok_d = 1'b1;
            state_d = (det_count_q == '0) ? CtxRecord : CtxDetEval;
          end else begin
            conf_ok_d = 1'b1;
            state_d   = conf_has_q ? CtxConfEval : CtxRecord;
            status_d  = AcqNotConfirmed;
          end
        end
      end
      CtxDetEval: begin
        if (prod_ready_q) begin
          det_hit_d = thr_hit_q;
          if (!thr_hit_q) begin
            state_d = CtxRecord;
          end else if (!desc_q.b0.handover) begin
            state_d  = CtxRecord;
            status_d = AcqDetected;
          end else begin
            state_d = CtxConfReady;
          end
        end
      end
      CtxConfReady: begin
        if (run_hs_i) begin
          state_d = CtxConf;
        end
      end
      CtxConfEval: begin
        if (prod_ready_q) begin
          confirmed_d = thr_hit_q && conf_match_q;
          if (!(thr_hit_q && conf_match_q)) begin
            state_d  = CtxRecord;
            status_d = AcqNotConfirmed;
          end else if (!wrap_found_q) begin
            state_d  = CtxRecord;
            status_d = AcqNoBoundary;
          end else begin
            state_d = CtxHoReq;
          end
        end
      end
      CtxHoReq: begin
        if (ho_req_ready_i) begin
          state_d = CtxHoWait;
        end
      end
      CtxHoWait: begin
        if (ho_done_i) begin
          state_d  = CtxRecord;
          status_d = ho_status_i;
        end
      end
      CtxRecord: begin
        if (rec_done_i) begin
          state_d = CtxFree;
        end
      end
      default:  state_d = CtxFree;
    endcase
  end

  `ACG_FF(state_q, state_d, CtxFree, clk_i, rst_ni)
  `ACG_FF(status_q, status_d, AcqDone, clk_i, rst_ni)
  `ACG_FF(n0_ok_q, n0_ok_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(ran_q, ran_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(done_seen_q, done_seen_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(res_seen_q, res_seen_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(aborted_q, aborted_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(det_ok_q, det_ok_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(peaks_ok_q, peaks_ok_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(det_hit_q, det_hit_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(conf_ok_q, conf_ok_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(confirmed_q, confirmed_d, 1'b0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Decision inputs: the product's compare and n1, the confirmation's match, the handover answer
  // ---------------------------------------------------------------------------------------------
  always_comb begin : decision_inputs
    // 16 N >= thr F on the peak 0 of the dwell being decided, registered with the product.
    thr_hit_d    = ((ProdWidth'((state_q == CtxConfEval) ? conf_peak_q.amp : det_peaks_q[0].amp)
                    << ThrFracBits) >= mul_p_i);
    // n1 = n0 + A N T with N = ncoh ncnc from the product unit, A = 4 >> rate.
    n1_d = n0_q + (SampleIdxWidth'(mul_p_i[31:0]) << (LogT + 2 - 32'(desc_q.b0.rate)));
    conf_has_d = (res_count_i != '0);
    conf_match_d = conf_match(
      res_peaks[0].code,
      res_peaks[0].hyp,
      res_peaks[0].bin,
      det_peaks_q[0].code,
      det_peaks_q[0].hyp,
      det_peaks_q[0].bin
    );
    ho_ok_d = ho_done_i && (ho_status_i inside {AcqHandedOver, AcqHoCfgError});
  end

  // Cycles since the confirmation: 1 in the cycle after it, counting while the handover runs.
  always_comb begin : confirmation_age
    conf_age_d = (conf_age_q != '1) ? conf_age_q + 1'b1 : conf_age_q;
    if (state_q == CtxConfEval) begin
      conf_age_d = 32'd1;
    end
  end

  // Load enables of the result registers.
  logic det_done_load;
  logic conf_done_load;
  logic det_res_load;
  logic conf_res_load;
  logic ho_answer_load;
  logic n1_load;

  assign det_done_load  = done_i && in_det;
  assign conf_done_load = done_i && in_conf;
  assign det_res_load   = res_i && in_det;
  assign conf_res_load  = res_i && in_conf;
  assign ho_answer_load = ho_done_i && (state_q == CtxHoWait);
  assign n1_load        = (state_q == CtxSize) && mul_done_i;

  `ACG_FF(prod_ready_q, mul_done_i, 1'b0, clk_i, rst_ni)
  `ACG_FFL(thr_hit_q, thr_hit_d, mul_done_i, 1'b0, clk_i, rst_ni)
  `ACG_FFL(ho_ok_q, ho_ok_d, take_i || ho_answer_load, 1'b0, clk_i, rst_ni)
  `ACG_FFL(conf_age_q, conf_age_d, (state_q inside {CtxConfEval, CtxHoReq}), '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------------------------
  // Datapath registers: descriptor, start indices, dwell values, results, handover answer. The
  // registers that steer the state (dwell status, counts, match and boundary flags) are reset.
  // ---------------------------------------------------------------------------------------------
  `ACG_FFLNR(desc_q, desc_i, take_i, clk_i)
  `ACG_FFLNR(n0_q, check_n0_i, state_q == CtxChecked, clk_i)
  `ACG_FFLNR(n1_q, n1_d, n1_load, clk_i)
  `ACG_FFL(dwell_status_q, run_status_i, done_i, DwellOk, clk_i, rst_ni)
  // The detection dwell's replica end starts the confirmation's replica.
  `ACG_FFLNR(rho_chip_q, run_rho_chip_i, det_done_load, clk_i)
  `ACG_FFLNR(rho_frac_q, run_rho_frac_i, det_done_load, clk_i)
  // The confirmation's period start of the detection peak's code.
  `ACG_FFL(wrap_found_q, run_wrap_found_i[det_code], conf_done_load, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(wrap_m_q, run_wrap_m_i[det_code], conf_done_load, clk_i)
  `ACG_FFLNR(wrap_chip_q, run_wrap_chip_i[det_code], conf_done_load, clk_i)
  `ACG_FFLNR(wrap_frac_q, run_wrap_frac_i[det_code], conf_done_load, clk_i)
  `ACG_FFLNR(det_peaks_q, res_peaks, det_res_load, clk_i)
  `ACG_FFL(det_count_q, res_count_i, det_res_load, '0, clk_i, rst_ni)
  `ACG_FFLNR(det_floor_q, res_floor_i, det_res_load, clk_i)
  `ACG_FFLNR(conf_peak_q, res_peaks[0], conf_res_load, clk_i)
  `ACG_FFLNR(conf_floor_q, res_floor_i, conf_res_load, clk_i)
  `ACG_FFL(conf_has_q, conf_has_d, conf_res_load, 1'b0, clk_i, rst_ni)
  `ACG_FFL(conf_match_q, conf_match_d, conf_res_load, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(ho_chan_q, ho_chan_i, ho_answer_load, clk_i)
  `ACG_FFLNR(ho_start_q, ho_start_idx_i, ho_answer_load, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Code buffer, correlator use and cycle counts
  // ---------------------------------------------------------------------------------------------
  // The buffer is held while a dwell of the job may still read it: to the detection's
  // completion (done_seen_q) without handover; with handover to the decision without a
  // confirmation or to the confirmation's completion. Every way to the record releases it.
  always_comb begin : code_buffer
    hold_buf = 1'b0;
    case (state_q)
      CtxCheck, CtxChecked, CtxSize, CtxLoad, CtxLoadWait, CtxReady, CtxConfReady: hold_buf = 1'b1;
      CtxDet: hold_buf = desc_q.b0.handover || !done_seen_q;
      CtxDetEval: hold_buf = desc_q.b0.handover;
      CtxConf: hold_buf = !done_seen_q;
      default: ;
    endcase
  end

  always_comb begin : cycle_counts
    zpend_d = zpend_q;
    if (run_hs_i) begin
      zpend_d = 1'b1;
    end else if (zend_i) begin
      zpend_d = 1'b0;
    end
    job_cnt_d = job_cnt_q + 32'(owner_i);
    mac_cnt_d = mac_cnt_q + 32'(zitem_i);
    if (take_i) begin
      job_cnt_d = take_cycles_i;
      mac_cnt_d = '0;
    end
  end

  `ACG_FFL(buf_q, take_buf_i, take_i, 1'b0, clk_i, rst_ni)
  `ACG_FF(zpend_q, zpend_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(job_cnt_q, job_cnt_d, '0, clk_i, rst_ni)
  `ACG_FF(mac_cnt_q, mac_cnt_d, '0, clk_i, rst_ni)

  assign hold_buf_o = hold_buf;
  assign buf_o      = buf_q;
  assign zpend_o    = zpend_q;

  // ---------------------------------------------------------------------------------------------
  // Requests and the dwell to issue
  // ---------------------------------------------------------------------------------------------
  always_comb begin : requests
    free_o = (state_q == CtxFree);
    check_o = (state_q == CtxCheck);
    desc_o = desc_q;
    load_req_o = (state_q == CtxLoad);
    load_wait_o = (state_q == CtxLoadWait);
    ready_o = (state_q == CtxReady);
    conf_ready_o = (state_q == CtxConfReady);
    handover_o = desc_q.b0.handover;
    ho_undecided_o = desc_q.b0.handover && (state_q inside {CtxDet, CtxDetEval});
    pre_issue_o = (state_q inside {CtxCheck, CtxChecked, CtxSize, CtxLoad, CtxLoadWait, CtxReady});
    // A job whose dwell is in progress owns the correlator through that dwell (zpend_o); a
    // handover job's detection decision may still need it for the confirmation.
    need_o = pre_issue_o || (state_q == CtxConfReady) || ho_undecided_o;
    ho_req_o = (state_q == CtxHoReq);
    ho_wait_o = (state_q == CtxHoWait);
    rec_req_o = (state_q == CtxRecord);
    // Not in the cycle after the product: it is consumed then.
    mul_req_o = (state_q inside {CtxSize, CtxDetEval, CtxConfEval}) && !prod_ready_q;
    mul_a_o = (state_q == CtxSize) ? desc_q.b0.ncnc : desc_q.b0.thr;
    mul_b_o      = (state_q == CtxSize) ? 32'(desc_q.b0.ncoh)
                 : (state_q == CtxConfEval) ? conf_floor_q : det_floor_q;
  end

  // The confirmation continues the replica from the detection's end and dumps no map.
  always_comb begin : dwell_job
    logic conf;
    conf           = (state_q == CtxConfReady);
    job_o          = '0;
    job_o.confirm  = conf;
    job_o.code_buf = buf_q;
    job_o.n0       = conf ? n1_q : n0_q;
    for (int unsigned g = 0; g < NG; g++) begin
      job_o.code_len[g] = desc_q.code[g].code_len;
      job_o.boc_en[g]   = desc_q.code[g].boc_en;
      job_o.rho_chip[g] = conf ? rho_chip_q[g] : desc_q.b2.rho_chip;
      job_o.rho_frac[g] = conf ? rho_frac_q[g] : desc_q.b2.rho_frac;
    end
    job_o.code_rate   = desc_q.b2.code_rate;
    job_o.dopp_centre = desc_q.b1.dopp_centre;
    job_o.dopp_step   = desc_q.b1.dopp_step;
    job_o.qthr        = desc_q.b0.qthr;
    job_o.phase_count = desc_q.b0.phase_count;
    job_o.ncnc        = desc_q.b0.ncnc;
    job_o.ncoh        = desc_q.b0.ncoh;
    job_o.map_shift   = desc_q.b0.map_shift;
    job_o.map_dump    = desc_q.b0.map_dump && !conf;
    job_o.bypass      = desc_q.b0.bypass;
    job_o.groups      = desc_q.b0.groups;
    job_o.rate        = desc_q.b0.rate;
    job_o.band        = desc_q.b0.band;
    job_o.tag         = desc_q.b0.tag;
  end

  assign ho_n1_o        = n1_q;
  assign ho_hyp_o       = conf_peak_q.hyp;
  assign ho_bin_o       = conf_peak_q.bin;
  assign ho_wrap_m_o    = wrap_m_q;
  assign ho_wrap_chip_o = wrap_chip_q;
  assign ho_wrap_frac_o = wrap_frac_q;
  assign ho_code_o      = desc_q.code[conf_peak_q.code[CodeIdxWidth-1:0]];
  assign ho_conf_age_o  = conf_age_q;

  // ---------------------------------------------------------------------------------------------
  // Job-done record: results that do not exist read 0
  // ---------------------------------------------------------------------------------------------
  always_comb begin : record_beats
    job_beat0_t  b0;
    job_beat1_t  b1;
    job_beat10_t beat10;
    peak_rec_t   peak;
    b0             = '0;
    b0.rec_type    = RecJobDone;
    b0.tag         = desc_q.b0.tag;
    b0.status      = status_q;
    b0.peaks       = peaks_ok_q ? 8'(det_count_q) : 8'd0;
    b0.ho_chan     = ho_ok_q ? ho_chan_q : NoChannel;
    b0.detected    = det_hit_q;
    b0.confirmed   = confirmed_q;
    b0.handed_over = (status_q == AcqHandedOver);
    b0.start_idx   = n0_ok_q ? n0_q : '0;
    b1             = '0;
    b1.floor       = det_ok_q ? det_floor_q : '0;
    b1.mac_cycles  = ran_q ? mac_cnt_q : '0;
    b1.job_cycles  = ran_q ? job_cnt_q : '0;
    b1.conf_floor  = conf_ok_q ? conf_floor_q : '0;
    rec_beats_o    = '0;
    rec_beats_o[0] = b0;
    rec_beats_o[1] = b1;
    for (int unsigned k = 0; k < NP; k++) begin
      peak = '0;
      if (peaks_ok_q && (k < 32'(det_count_q))) begin
        peak.amp  = det_peaks_q[k].amp;
        peak.code = det_peaks_q[k].code;
        peak.bin  = det_peaks_q[k].bin;
        peak.hyp  = det_peaks_q[k].hyp;
      end
      rec_beats_o[2+k] = peak;
    end
    beat10 = '0;
    if (conf_ok_q && conf_has_q) begin
      beat10.amp  = conf_peak_q.amp;
      beat10.code = conf_peak_q.code;
      beat10.bin  = conf_peak_q.bin;
      beat10.hyp  = conf_peak_q.hyp;
    end
    beat10.ho_start         = ho_ok_q ? ho_start_q : '0;
    rec_beats_o[RecBeats-1] = beat10;
    job_tag_o               = b0.tag;
    job_status_o            = status_q;
    job_chan_o              = b0.ho_chan;
    job_cycles_o            = b1.job_cycles;
    job_mac_o               = b1.mac_cycles;
    job_refused_o           = (32'(status_q) >= 32'(AcqBadRate));
  end

  // Reserved halves of the peak records.
  logic unused_peak_rsvd;
  always_comb begin : unused_bits
    unused_peak_rsvd = 1'b0;
    for (int unsigned k = 0; k < NP; k++) begin
      unused_peak_rsvd = unused_peak_rsvd ^ (^res_peaks_i[k].rsvd_64);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_beats, (RecBeats == 11) && (NP == 8))
  `ACG_ASSERT_INIT(check_n1_width, LogT + 2 + 32 <= SampleIdxWidth)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  logic state_known;
  assign state_known = state_q inside {CtxFree, CtxCheck, CtxChecked, CtxSize, CtxLoad, CtxLoadWait,
                                       CtxReady, CtxDet, CtxDetEval, CtxConfReady, CtxConf,
                                       CtxConfEval, CtxHoReq, CtxHoWait, CtxRecord};
  `ACG_ASSERT(state_legal, state_known, clk_i, rst_ni)
  // Events reach this context only in the states that expect them.
  `ACG_ASSUME(take_when_free, take_i |-> free_o, clk_i, rst_ni)
  `ACG_ASSUME(done_expected, done_i |-> (in_det || in_conf), clk_i, rst_ni)
  `ACG_ASSUME(res_expected, res_i |-> (in_det || in_conf), clk_i, rst_ni)
  `ACG_ASSUME(done_once, done_i |-> !done_seen_q, clk_i, rst_ni)
  `ACG_ASSUME(res_once, res_i |-> !res_seen_q, clk_i, rst_ni)
  `ACG_ASSUME(mul_expected, mul_done_i |-> mul_req_o, clk_i, rst_ni)
  `ACG_ASSUME(run_expected, run_hs_i |-> (ready_o || conf_ready_o), clk_i, rst_ni)
  `ACG_ASSUME(load_ready_expected, load_ready_i |-> load_req_o, clk_i, rst_ni)
  `ACG_ASSUME(load_done_expected, load_done_i |-> load_wait_o, clk_i, rst_ni)
  `ACG_ASSUME(ho_ready_expected, ho_req_ready_i |-> ho_req_o, clk_i, rst_ni)
  `ACG_ASSUME(ho_done_expected, ho_done_i |-> ho_wait_o, clk_i, rst_ni)
  `ACG_ASSUME(rec_expected, rec_done_i |-> rec_req_o, clk_i, rst_ni)
  `ACG_ASSUME(z_expected, (zitem_i || zend_i) |-> zpend_q, clk_i, rst_ni)
  `ACG_ASSUME(zend_not_with_issue, zend_i |-> !run_hs_i, clk_i, rst_ni)
  // The buffer is held from the dispatch on, while a dwell of the job is in flight, and while a
  // confirmation may still come.
  `ACG_ASSERT(buf_held_at_issue, run_hs_i |-> hold_buf, clk_i, rst_ni)
  `ACG_ASSERT(buf_held_in_flight, zpend_q |-> hold_buf, clk_i, rst_ni)
  `ACG_ASSERT(buf_held_to_confirm, (state_q == CtxConfReady) |-> hold_buf, clk_i, rst_ni)
  `ACG_ASSERT(no_buf_when_free, free_o |-> !hold_buf && !zpend_q, clk_i, rst_ni)
  // A job that owns a cycle needs the correlator or has a dwell in progress.
  `ACG_ASSUME(owner_needs, owner_i |-> need_o || zpend_q, clk_i, rst_ni)
  // The handover asks only a confirmed job with a boundary; the answer is a handover status.
  `ACG_ASSERT(ho_confirmed, ho_req_o |-> confirmed_q && wrap_found_q, clk_i, rst_ni)
  `ACG_ASSUME(ho_status_legal,
              ho_done_i |-> ho_status_i inside {AcqHandedOver, AcqHoCfgError, AcqNoChannel}, clk_i,
              rst_ni)
  `ACG_ASSERT(record_stable, rec_req_o && !rec_done_i |=> $stable(rec_beats_o), clk_i, rst_ni)
  // The product pulse comes only while one is asked, and the decision follows it.
  `ACG_ASSERT(decide_after_product,
              prod_ready_q |-> (state_q inside {CtxSize, CtxDetEval, CtxConfEval}), clk_i, rst_ni)
  `ACG_ASSERT(age_from_confirmation,
              (state_q == CtxHoReq) && (state_d == CtxHoWait) |-> (conf_age_q != '0), clk_i, rst_ni)
  `ACG_COVER(cover_not_confirmed, (state_q == CtxConfEval) && (state_d == CtxRecord), clk_i, rst_ni)
  `ACG_COVER(cover_aborted, dwell_end && aborted_q, clk_i, rst_ni)
`endif

endmodule
