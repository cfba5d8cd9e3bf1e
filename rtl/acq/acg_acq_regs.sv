// Register window of the acquisition unit (0x0C000 .. 0x0CFFF; the register map, section
// Acquisition): queue control and status, ring base and size, HEAD, TAIL, the read-error log,
// the job and cycle counters, ACQ_LAST, ACQ_HO_LATENCY, the handover pool and templates, ACQ_CFG.
// Function: an access is decoded from the low 12 address bits. Only whole 32-bit words are
// accepted; a partial strobe, a misaligned or unmapped offset, a pool word beyond the channels
// or a write to a read-only register answers SLVERR and changes nothing. An ACQ_CTRL write of 1
// while the queue is stopped checks ACQ_BASE (4 KiB aligned, below 2^40) and ACQ_SIZE (1..12):
// accepted, the queue runs with that base and size (start_o pulses, HEAD, TAIL and the cycle
// counters clear); refused, ACQ_STATUS[2] is set. A write of 0 stops the queue. A read error
// logs its address and response; one of the current run (a descriptor read with qerr_stop_i, or
// a memory-code read) also sets ACQ_STATUS[1] and stops the queue. evt_error_o pulses once per
// stop: at the first error of a run, whichever read it is and however many follow; a stale
// descriptor read's error, which stops nothing, is raised unless the run already stopped.
// Latency: reg_rsp_valid_o one cycle after reg_req_valid_i; a write takes effect at the end of
// its cycle; events and counters one cycle after their input pulses.
// Handshakes: reg_req_valid_i is a pulse with one access outstanding; every other input is a
// one-cycle pulse or a level.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_regs #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type reg_req_t = acg_pkg::reg_req_t,
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned PoolWords = (NC + 31) / 32
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Register window
  input logic reg_req_valid_i,  // access, one-cycle pulse
  input reg_req_t reg_req_i,
  output logic reg_rsp_valid_o,  // answer, one-cycle pulse
  output reg_rsp_t reg_rsp_o,
  // Queue control
  output logic run_o,  // the queue fetches and dispatches
  output logic start_o,  // an accepted enable (pulse): TAIL and the queue entries clear
  output logic [acg_pkg::AxiAddrWidth-1:0] base_o,  // descriptor ring base of the run
  output logic [3:0] size_o,  // log2 of the descriptor slots of the run
  output logic [31:0] head_o,  // ACQ_HEAD
  input logic [31:0] tail_i,  // ACQ_TAIL
  // Read errors (pulses): descriptor fetch and code load
  input logic qerr_valid_i,  // a descriptor read failed
  input logic qerr_stop_i,  // with qerr_valid_i: a read of the current run
  input logic [acg_pkg::AxiAddrWidth-1:0] qerr_addr_i,  // its request address
  input logic [1:0] qerr_resp_i,  // its response
  input logic lerr_valid_i,  // a memory-code read failed
  input logic [acg_pkg::AxiAddrWidth-1:0] lerr_addr_i,
  input logic [1:0] lerr_resp_i,
  // Job events
  input logic job_done_i,  // a job-done record was sent (pulse)
  input logic [7:0] job_tag_i,  // its tag, status and handover channel
  input acg_acq_pkg::acq_status_e job_status_i,
  input logic [15:0] job_chan_i,
  input logic [31:0] job_cycles_i,  // its job cycles
  input logic [31:0] job_mac_i,  // its correlator running cycles
  input logic job_refused_i,  // with job_done_i: refused by the descriptor checks
  input logic ho_lat_valid_i,  // a handed-over channel had its first grant (pulse)
  input logic [31:0] ho_lat_i,  // cycles since the confirmation, saturated
  input logic idle_i,  // nothing queued, prepared, running or waiting
  // Handover configuration
  output logic [NC-1:0] pool_o,  // ACQ_HO_POOL bit per global channel
  output acg_acq_pkg::ho_template_t [acg_acq_pkg::NumTemplates-1:0] templates_o,
  // Events (one-cycle pulses)
  output logic evt_job_done_o,  // IRQ_STATUS[16]
  output logic evt_error_o  // IRQ_STATUS[5]
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned OffsetWidth = 12;
  localparam int unsigned TemplateWords = 5;  // T0 .. T4
  localparam int unsigned T0Width = 22;  // epoch_periods .. sec_len
  localparam int unsigned PoolBits = PoolWords * 32;
  localparam int unsigned RingAlignBits = 12;
  localparam logic [31:0] LastReset = 32'hFFFF_0000;
  // ACQ_STATUS bits
  localparam int unsigned StRunning = 0;
  localparam int unsigned StErrStop = 1;
  localparam int unsigned StRefused = 2;
  localparam int unsigned StIdle = 3;

  typedef logic [31:0] word_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  offset_t                            offset;
  logic                               access_whole;
  logic                               access_write;
  logic                               hit_pool;
  logic                               hit_template;
  logic    [$clog2(NumTemplates)-1:0] template_idx;
  logic    [                     2:0] template_word;
  logic    [                     3:0] pool_idx;

  always_comb begin : decode
    offset = reg_req_i.addr[OffsetWidth-1:0];
    // Reads carry no strobe; writes need all four byte lanes.
    access_whole = (offset[1:0] == 2'b00) && (!reg_req_i.write || (reg_req_i.wstrb == 4'hF));
    access_write = reg_req_valid_i && access_whole && reg_req_i.write;
    pool_idx = offset[5:2];
    hit_pool = (offset[OffsetWidth-1:6] == RegHoPool[OffsetWidth-1:6])
            && (32'(pool_idx) < PoolWords);
    template_idx = offset[6:5];
    template_word = offset[4:2];
    hit_template = (offset[OffsetWidth-1:7] == RegTemplate[OffsetWidth-1:7])
                && (32'(template_word) < TemplateWords);
  end

  // ---------------------------------------------------------------------------------------------
  // Queue control: enable checks, run state, status bits
  // ---------------------------------------------------------------------------------------------
  logic        run_d;
  logic        run_q;
  logic        start;
  logic        refused_d;
  logic        refused_q;
  logic        err_stop_d;
  logic        err_stop_q;
  word_t       base_lo_q;
  word_t       base_hi_q;
  logic  [3:0] size_q;
  word_t       head_d;
  word_t       head_q;
  logic        wr_ctrl;
  logic        wr_status;
  logic        enable_ok;
  logic        err_any;
  logic        err_stop;

  always_comb begin : queue_control
    wr_ctrl = access_write && (offset == RegCtrl);
    wr_status = access_write && (offset == RegStatus);
    enable_ok = (base_lo_q[RingAlignBits-1:0] == '0) && (base_hi_q[31:AxiAddrWidth-32] == '0)
             && (size_q != '0) && (32'(size_q) <= RingSizeMax);
    err_any = qerr_valid_i || lerr_valid_i;
    err_stop = (qerr_valid_i && qerr_stop_i) || lerr_valid_i;
    run_d = run_q;
    start = 1'b0;
    refused_d = refused_q;
    err_stop_d = err_stop_q;
    if (wr_status && reg_req_i.wdata[StRefused]) begin
      refused_d = 1'b0;
    end
    if (wr_status && reg_req_i.wdata[StErrStop]) begin
      err_stop_d = 1'b0;
    end
    if (wr_ctrl) begin
      if (!reg_req_i.wdata[0]) begin
        run_d = 1'b0;
      end else if (!run_q && enable_ok) begin
        run_d = 1'b1;
        start = 1'b1;
      end else if (!run_q) begin
        refused_d = 1'b1;
      end
    end
    // A read error of the run stops the queue whatever the write of the same cycle asked.
    if (err_stop) begin
      run_d      = 1'b0;
      start      = 1'b0;
      err_stop_d = 1'b1;
    end
    head_d = head_q;
    if (access_write && (offset == RegHead)) begin
      head_d = reg_req_i.wdata;
    end
    if (start) begin
      head_d = '0;
    end
  end

  `ACG_FF(run_q, run_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(start_o, start, 1'b0, clk_i, rst_ni)
  `ACG_FF(refused_q, refused_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(err_stop_q, err_stop_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(base_lo_q, reg_req_i.wdata, access_write && (offset == RegBaseLo), '0, clk_i, rst_ni)
  `ACG_FFL(base_hi_q, reg_req_i.wdata, access_write && (offset == RegBaseHi), '0, clk_i, rst_ni)
  `ACG_FFL(size_q, reg_req_i.wdata[3:0], access_write && (offset == RegSize), '0, clk_i, rst_ni)
  logic [AxiAddrWidth-1:0] base;

  assign base = {base_hi_q[AxiAddrWidth-33:0], base_lo_q};

  `ACG_FFL(base_o, base, start, '0, clk_i, rst_ni)
  `ACG_FFL(size_o, size_q, start, '0, clk_i, rst_ni)
  `ACG_FF(head_q, head_d, '0, clk_i, rst_ni)

  // The queue runs from the cycle after the start pulse, when TAIL and the entries are clear.
  assign run_o  = run_q && !start_o;
  assign head_o = head_q;

  // ---------------------------------------------------------------------------------------------
  // Read-error log: the latest failing request (the queue's when both fail in one cycle)
  // ---------------------------------------------------------------------------------------------
  logic [AxiAddrWidth-1:0] err_addr_d;
  logic [AxiAddrWidth-1:0] err_addr_q;
  logic [             1:0] err_resp_d;
  logic [             1:0] err_resp_q;
  logic                    err_valid_q;
  logic                    evt_error_d;
  logic                    evt_error_q;
  logic                    run_errored_d;
  logic                    run_errored_q;

  always_comb begin : error_log
    err_addr_d    = qerr_valid_i ? qerr_addr_i : lerr_addr_i;
    err_resp_d    = qerr_valid_i ? qerr_resp_i : lerr_resp_i;
    // One event per stop: the run's first error raises it, later ones of the run do not.
    evt_error_d   = err_any && !run_errored_q;
    run_errored_d = run_errored_q;
    if (start) begin
      run_errored_d = 1'b0;
    end
    if (err_stop) begin
      run_errored_d = 1'b1;
    end
  end

  `ACG_FFL(err_addr_q, err_addr_d, err_any, '0, clk_i, rst_ni)
  `ACG_FFL(err_resp_q, err_resp_d, err_any, '0, clk_i, rst_ni)
  `ACG_FFL(err_valid_q, 1'b1, err_any, 1'b0, clk_i, rst_ni)
  `ACG_FF(evt_error_q, evt_error_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(run_errored_q, run_errored_d, 1'b0, clk_i, rst_ni)

  assign evt_error_o = evt_error_q;

  // ---------------------------------------------------------------------------------------------
  // Job counters, ACQ_LAST, ACQ_HO_LATENCY
  // ---------------------------------------------------------------------------------------------
  word_t jobs_done_d;
  word_t jobs_done_q;
  word_t jobs_refused_d;
  word_t jobs_refused_q;
  word_t last_d;
  word_t cyc_job_d;
  word_t cyc_job_q;
  word_t cyc_mac_d;
  word_t cyc_mac_q;
  word_t last_q;
  word_t ho_lat_q;
  logic  evt_job_done_q;

  always_comb begin : job_counters
    jobs_done_d    = jobs_done_q + 32'(job_done_i);
    jobs_refused_d = jobs_refused_q + 32'(job_done_i && job_refused_i);
    last_d         = {job_chan_i, job_status_i, job_tag_i};
  end

  always_comb begin : cycle_counters
    cyc_job_d = cyc_job_q;
    cyc_mac_d = cyc_mac_q;
    if (job_done_i) begin
      cyc_job_d = cyc_job_q + job_cycles_i;
      cyc_mac_d = cyc_mac_q + job_mac_i;
    end
    if (start) begin
      cyc_job_d = '0;
      cyc_mac_d = '0;
    end
  end

  `ACG_FF(jobs_done_q, jobs_done_d, '0, clk_i, rst_ni)
  `ACG_FF(jobs_refused_q, jobs_refused_d, '0, clk_i, rst_ni)
  `ACG_FF(cyc_job_q, cyc_job_d, '0, clk_i, rst_ni)
  `ACG_FF(cyc_mac_q, cyc_mac_d, '0, clk_i, rst_ni)
  `ACG_FFL(last_q, last_d, job_done_i, LastReset, clk_i, rst_ni)
  `ACG_FFL(ho_lat_q, ho_lat_i, ho_lat_valid_i, '0, clk_i, rst_ni)
  `ACG_FF(evt_job_done_q, job_done_i, 1'b0, clk_i, rst_ni)

  assign evt_job_done_o = evt_job_done_q;

  // ---------------------------------------------------------------------------------------------
  // Handover pool and templates
  // ---------------------------------------------------------------------------------------------
  word_t [   PoolWords-1:0]                    pool_q;
  word_t [NumTemplates-1:0][TemplateWords-1:0] template_q;
  logic  [    PoolBits-1:0]                    pool_bits;

  for (genvar w = 0; w < PoolWords; w++) begin : gen_pool
    // Bits of channels this configuration does not have are reserved: not stored.
    localparam int unsigned Bits = (NC - 32 * w >= 32) ? 32 : NC - 32 * w;
    localparam word_t Mask = (Bits == 32) ? '1 : word_t'((64'd1 << Bits) - 1);
    logic  write;
    word_t pool_d;
    assign write  = access_write && hit_pool && (32'(pool_idx) == w);
    assign pool_d = reg_req_i.wdata & Mask;
    `ACG_FFL(pool_q[w], pool_d, write, '0, clk_i, rst_ni)
  end

  assign pool_bits = pool_q;
  assign pool_o    = pool_bits[NC-1:0];

  if (PoolBits > NC) begin : gen_pool_unused
    logic unused_pool_bits;
    assign unused_pool_bits = ^pool_bits[PoolBits-1:NC];
  end

  for (genvar t = 0; t < NumTemplates; t++) begin : gen_template
    for (genvar k = 0; k < TemplateWords; k++) begin : gen_word
      localparam word_t Mask = (k == 0) ? word_t'((1 << T0Width) - 1) : '1;
      logic  write;
      word_t template_d;
      assign write = access_write && hit_template && (32'(template_idx) == t)
                  && (32'(template_word) == k);
      assign template_d = reg_req_i.wdata & Mask;
      `ACG_FFL(template_q[t][k], template_d, write, '0, clk_i, rst_ni)
    end
    // T0 holds the low fields, T1 .. T4 sec_code: the struct's packing from bit 0 up.
    assign templates_o[t] = ho_template_t'({
      template_q[t][4],
      template_q[t][3],
      template_q[t][2],
      template_q[t][1],
      template_q[t][0][T0Width-1:0]
    });
  end

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  logic     rsp_valid_q;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  always_comb begin : response
    word_t rdata;
    logic  read_only;
    logic  mapped;
    rdata     = '0;
    read_only = 1'b1;
    mapped    = 1'b1;
    case (1'b1)
      hit_pool: begin
        rdata     = pool_q[pool_idx];
        read_only = 1'b0;
      end
      hit_template: begin
        rdata     = template_q[template_idx][template_word];
        read_only = 1'b0;
      end
      default: begin
        case (offset)
          RegCtrl: begin
            rdata     = {31'd0, run_q};
            read_only = 1'b0;
          end
          RegStatus: begin
            rdata[StRunning] = run_q;
            rdata[StErrStop] = err_stop_q;
            rdata[StRefused] = refused_q;
            rdata[StIdle]    = idle_i;
            read_only = 1'b0;
          end
          RegBaseLo: begin
            rdata     = base_lo_q;
            read_only = 1'b0;
          end
          RegBaseHi: begin
            rdata     = base_hi_q;
            read_only = 1'b0;
          end
          RegSize: begin
            rdata     = {28'd0, size_q};
            read_only = 1'b0;
          end
          RegHead: begin
            rdata     = head_q;
            read_only = 1'b0;
          end
          RegTail:        rdata = tail_i;
          RegErrAddrLo:   rdata = err_addr_q[31:0];
          RegErrAddrHi:   rdata = 32'(err_addr_q[AxiAddrWidth-1:32]);
          RegErrResp:     rdata = {23'd0, err_valid_q, 6'd0, err_resp_q};
          RegJobsDone:    rdata = jobs_done_q;
          RegJobsRefused: rdata = jobs_refused_q;
          RegCycJob:      rdata = cyc_job_q;
          RegCycMac:      rdata = cyc_mac_q;
          RegLast:        rdata = last_q;
          RegHoLatency:   rdata = ho_lat_q;
          RegCfg: begin
            rdata = {
              8'(Cfg.gc_codes_max),
              8'(Cfg.doppler_bins),
              8'($clog2(Cfg.gc_taps)),
              8'(Cfg.gc_sections)
            };
          end
          default:        mapped = 1'b0;
        endcase
      end
    endcase
    rsp_d       = '0;
    rsp_d.error = !access_whole || !mapped || (reg_req_i.write && read_only);
    rsp_d.rdata = rsp_d.error ? '0 : rdata;
  end

  `ACG_FF(rsp_valid_q, reg_req_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(rsp_q, rsp_d, reg_req_valid_i, clk_i)

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_pool_words, (PoolWords >= 1) && (PoolWords <= 16))
  `ACG_ASSERT_INIT(check_template_bits, $bits(ho_template_t) == T0Width + 128)

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_valid_known, !$isunknown(reg_req_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(req_known, reg_req_valid_i |-> !$isunknown(reg_req_i), clk_i, rst_ni)
  `ACG_ASSUME(one_outstanding, reg_req_valid_i |=> !reg_req_valid_i, clk_i, rst_ni)
  // The register file forwards the full address of window 0x0C000 only.
  logic in_window;
  assign in_window = (reg_req_i.addr[RegAddrWidth-1:OffsetWidth]
                   == WinBase[RegAddrWidth-1:OffsetWidth]);
  `ACG_ASSUME(in_window_only, reg_req_valid_i |-> in_window, clk_i, rst_ni)
  `ACG_ASSERT(events_known, !$isunknown({qerr_valid_i, lerr_valid_i, job_done_i, ho_lat_valid_i}),
              clk_i, rst_ni)
  `ACG_ASSERT(rsp_known, reg_rsp_valid_o |-> !$isunknown(reg_rsp_o), clk_i, rst_ni)
  // A refused write changes nothing: the enable starts a run only from the stopped state.
  `ACG_ASSERT(start_from_stop, start |-> !run_q, clk_i, rst_ni)
  `ACG_ASSERT(error_stops, err_stop |=> !run_q, clk_i, rst_ni)
  // The error event: raised by the run's first stop; a stale descriptor read's error alone
  // leaves a running queue running and its status without the stop bit.
  `ACG_ASSERT(stop_raised, err_stop && !run_errored_q |=> evt_error_q, clk_i, rst_ni)
  `ACG_ASSERT(no_event_after_stop, run_errored_q |-> !evt_error_d, clk_i, rst_ni)
  logic stale_alone;
  assign stale_alone = qerr_valid_i && !qerr_stop_i && !lerr_valid_i;
  `ACG_ASSERT(stale_no_stop, stale_alone && run_q && !wr_ctrl |=> run_q, clk_i, rst_ni)
  `ACG_ASSERT(stale_no_stop_bit, stale_alone && !err_stop_q && !wr_status |=> !err_stop_q, clk_i,
              rst_ni)
  `ACG_COVER(cover_stale_error, stale_alone, clk_i, rst_ni)
  `ACG_COVER(cover_enable_refused, wr_ctrl && reg_req_i.wdata[0] && !run_q && !enable_ok, clk_i,
             rst_ni)
`endif

endmodule
