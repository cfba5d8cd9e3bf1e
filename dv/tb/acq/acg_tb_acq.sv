// Unit harness of the group-correlator acquisition (acg_acq) in the configuration of the file
// list (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core clock (plusarg core_period_ps). The unit reads real band
// buffers (acg_sbuf, one per band, their lane and snapshot ports idle), each written by a
// sample player (acg_tb_acq_player: words loaded in bulk from acq_play_b<b>.hex, written at a
// programmable rate up to a limit the test raises); band_status comes from the buffers. The
// DMA read client (descriptors, memory codes) is answered by the test's memory model. The map
// port is drained here with ready low in map_stall_pct_i percent of the cycles (a seeded
// xorshift generator), every beat logged to acq_map.log as "<cycle> <last> <data>". Each lane's
// handover commands go to a scheduler stand-in (acg_tb_acq_sched_stub) that answers by the
// test's rules, updates the channel-state array (loaded by the test with chan_state_load_i)
// and sends the first slot grant. The register window is driven from the test by toggling
// reg_go_i; the answer lands in reg_rdata_o / reg_error_o when reg_done_count_o increments.
// Resets: rst_ni (the unit and the stand-ins) and rst_band_ni (buffers and players), raw,
// synchronized here. Design outputs towards the test are delayed by OutputDelayPs, so that a
// model woken at a clock edge reads the values the design presented at that edge.
// Checks: acg_tb_acq_checker on the unit's output protocols (chk_plant_valid_i plants a map
// valid at its input, to prove that it fires), the buffers' own assertions.
`include "acg/assertions.svh"

module acg_tb_acq
  import acg_pkg::*;
  import acg_tb_acq_pkg::*;
#(
  parameter int unsigned OutputDelayPs = 100,  // design outputs -> test
  parameter int unsigned PlayDepth = 16384,  // player words per band
  localparam int unsigned NB = Cfg.num_bands,
  localparam int unsigned NL = Cfg.num_lanes,
  localparam int unsigned NC = Cfg.num_channels,
  localparam int unsigned NLoc = NC / NL,
  localparam int unsigned NRP = NL + 2,
  localparam int unsigned PortAcq = NL,
  localparam int unsigned WordBits = 2 * Cfg.sbuf_comp_bits * SbufWordSamples,
  localparam int unsigned RegAw = RegAddrWidth
) (
  // ---- Clock, resets, configuration --------------------------------------------------------
  output logic                                  clk_o,                 // core clock
  input  logic                                  rst_ni,                // unit and stand-ins
  input  logic                                  rst_band_ni,           // buffers and players
  output logic                                  cfg_wearable_o,        // configuration built
  output logic         [            15:0]       host_cmd_bits_o,       // $bits(host_cmd_t)
  output logic         [            31:0]       cycle_o,               // core cycles from time 0
  // ---- Band buffers and sample players -----------------------------------------------------
  input  logic         [          NB-1:0]       band_run_i,            // band running
  input  logic         [          NB-1:0]       play_load_i,           // toggle: load the file
  input  logic         [          NB-1:0]       play_start_i,          // rising: restart
  input  logic         [          NB-1:0][31:0] play_limit_i,          // words released
  input  logic         [          NB-1:0][15:0] play_period_i,         // cycles per word
  output logic         [          NB-1:0][31:0] played_o,              // words written
  output band_status_t [          NB-1:0]       band_status_o,
  output logic         [          NB-1:0][31:0] acq_bursts_o,          // read bursts of the unit
  output logic         [          NB-1:0][31:0] acq_aborts_o,          // its burst aborts
  output logic         [          NB-1:0][31:0] acq_groups_o,          // groups it took
  output logic         [          NB-1:0][31:0] acq_groups_bad_o,      // of them not SbufOk
  // ---- DMA read client (the test is the memory) --------------------------------------------
  output logic                                  dma_rd_req_valid_o,
  input  logic                                  dma_rd_req_ready_i,
  output logic         [AxiAddrWidth-1:0]       dma_rd_req_addr_o,     // byte address
  output logic         [             7:0]       dma_rd_req_beats_o,
  input  logic                                  dma_rd_rsp_valid_i,
  output logic                                  dma_rd_rsp_ready_o,
  input  logic         [AxiDataWidth-1:0]       dma_rd_rsp_data_i,
  input  logic         [             1:0]       dma_rd_rsp_resp_i,
  input  logic                                  dma_rd_rsp_last_i,
  // ---- Map sink ----------------------------------------------------------------------------
  input  logic         [             7:0]       map_stall_pct_i,       // ready low, percent
  input  logic         [            31:0]       map_seed_i,            // taken in reset
  output logic         [            31:0]       map_beat_count_o,      // beats taken
  output logic         [            31:0]       map_rec_count_o,       // records (last beats)
  output logic         [            31:0]       map_job_count_o,       // job-done records
  output logic         [            31:0]       map_stall_count_o,     // cycles valid, not ready
  // ---- Handover stand-ins and channel states -----------------------------------------------
  input  logic         [            15:0]       ho_ready_delay_i,
  input  logic         [            15:0]       ho_answer_delay_i,
  input  logic         [            15:0]       ho_grant_delay_i,
  input  logic         [          NC-1:0]       ho_refuse_i,           // refuse this channel
  input  logic         [          NC-1:0]       ho_cfg_error_i,        // its START is illegal
  input  logic                                  chan_state_load_i,     // toggle: load the states
  input  chan_state_e  [          NC-1:0]       chan_state_set_i,
  output chan_state_e  [          NC-1:0]       chan_state_o,
  output logic         [          NC-1:0]       ho_pool_o,             // the unit's pool bits
  output logic         [            31:0]       ho_cmd_count_o,        // commands taken
  output logic         [            31:0]       ho_answer_count_o,     // answers of all lanes
  output logic         [            31:0]       ho_grant_count_o,      // first grants sent
  // ---- Register window ---------------------------------------------------------------------
  input  logic                                  reg_go_i,              // toggle: one access
  input  logic         [       RegAw-1:0]       reg_addr_i,
  input  logic                                  reg_write_i,
  input  logic         [            31:0]       reg_wdata_i,
  input  logic         [             3:0]       reg_wstrb_i,
  output logic         [            31:0]       reg_done_count_o,      // accesses answered
  output logic         [            31:0]       reg_rdata_o,
  output logic                                  reg_error_o,
  // ---- Events and status -------------------------------------------------------------------
  output logic         [            31:0]       evt_job_done_count_o,
  output logic         [            31:0]       evt_job_done_cycle_o,  // cycle of the last one
  output logic         [            31:0]       evt_error_count_o,
  output logic         [            31:0]       evt_error_cycle_o,
  output logic                                  idle_o,
  // ---- Checker proof -----------------------------------------------------------------------
  input  logic                                  chk_plant_valid_i      // ORed into the checker's
                                                                       // map valid (0 but in the
                                                                       // checker-fires test)
);

  // ---------------------------------------------------------------------------------------------
  // Clock, resets, cycle count
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic rst_band_n;

  acg_tb_clk_gen #(
    .Name    ("core"),
    .PeriodPs(2444)
  ) u_clk_core (
    .clk_o(clk)
  );

  assign clk_o = clk;

  acg_rst_sync u_rst_sync (
    .clk_i      (clk),
    .rst_ni     (rst_ni),
    .test_mode_i(1'b0),
    .rst_no     (rst_n)
  );

  acg_rst_sync u_rst_sync_band (
    .clk_i      (clk),
    .rst_ni     (rst_band_ni),
    .test_mode_i(1'b0),
    .rst_no     (rst_band_n)
  );

  assign cfg_wearable_o  = (Cfg.num_lanes == 1);
  // The test decodes the handover commands itself and checks its layout against this width.
  assign host_cmd_bits_o = 16'($bits(host_cmd_t));

  // The counts are the test's time base and monitors: no reset of the design clears them.
  initial begin
    cycle_o              = '0;
    acq_bursts_o         = '0;
    acq_aborts_o         = '0;
    acq_groups_o         = '0;
    acq_groups_bad_o     = '0;
    map_beat_count_o     = '0;
    map_rec_count_o      = '0;
    map_job_count_o      = '0;
    map_stall_count_o    = '0;
    ho_cmd_count_o       = '0;
    ho_answer_count_o    = '0;
    ho_grant_count_o     = '0;
    reg_done_count_o     = '0;
    evt_job_done_count_o = '0;
    evt_error_count_o    = '0;
  end

  always @(posedge clk) cycle_o <= cycle_o + 32'd1;

  // ---------------------------------------------------------------------------------------------
  // Band buffers with their sample players
  // ---------------------------------------------------------------------------------------------
  band_status_t [NB-1:0] band_status;
  logic         [NB-1:0] acq_rd_req_valid;
  logic         [NB-1:0] acq_rd_req_ready;
  sbuf_rd_req_t          acq_rd_req;
  logic         [NB-1:0] acq_rd_rsp_valid;
  logic         [NB-1:0] acq_rd_rsp_ready;
  sbuf_rd_rsp_t [NB-1:0] acq_rd_rsp;
  logic         [NB-1:0] acq_rd_abort;

  for (genvar b = 0; b < NB; b++) begin : gen_band
    logic                        wr_valid;
    logic                        wr_sos;
    logic         [WordBits-1:0] wr_word;
    logic         [     NRP-1:0] req_valid;
    logic         [     NRP-1:0] req_ready;
    sbuf_rd_req_t [     NRP-1:0] req;
    logic         [     NRP-1:0] rsp_valid;
    logic         [     NRP-1:0] rsp_ready;
    sbuf_rd_rsp_t [     NRP-1:0] rsp;
    logic         [     NRP-1:0] abort;

    acg_tb_acq_player #(
      .WordBits(WordBits),
      .Depth   (PlayDepth),
      .Index   (b)
    ) u_player (
      .clk_i     (clk),
      .rst_ni    (rst_band_n),
      .load_i    (play_load_i[b]),
      .start_i   (play_start_i[b]),
      .limit_i   (play_limit_i[b]),
      .period_i  (play_period_i[b]),
      .wr_valid_o(wr_valid),
      .wr_sos_o  (wr_sos),
      .wr_word_o (wr_word),
      .played_o  (played_o[b])
    );

    // Only the acquisition port has a client; the lane and snapshot ports stay idle.
    always_comb begin : ports
      req_valid          = '0;
      req                = '0;
      rsp_ready          = '1;
      abort              = '0;
      req_valid[PortAcq] = acq_rd_req_valid[b];
      req[PortAcq]       = acq_rd_req;
      rsp_ready[PortAcq] = acq_rd_rsp_ready[b];
      abort[PortAcq]     = acq_rd_abort[b];
    end

    assign acq_rd_req_ready[b] = req_ready[PortAcq];
    assign acq_rd_rsp_valid[b] = rsp_valid[PortAcq];
    assign acq_rd_rsp[b]       = rsp[PortAcq];

    acg_sbuf #(
      .Cfg          (Cfg),
      .sbuf_word_t  (sbuf_word_t),
      .sbuf_rd_req_t(sbuf_rd_req_t),
      .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
      .band_status_t(band_status_t)
    ) u_sbuf (
      .clk_i         (clk),
      .rst_ni        (rst_band_n),
      .band_run_i    (band_run_i[b]),
      .wr_valid_i    (wr_valid),
      .wr_sos_i      (wr_sos),
      .wr_word_i     (sbuf_word_t'(wr_word)),
      .status_o      (band_status[b]),
      .rd_req_valid_i(req_valid),
      .rd_req_ready_o(req_ready),
      .rd_req_i      (req),
      .rd_rsp_valid_o(rsp_valid),
      .rd_rsp_ready_i(rsp_ready),
      .rd_rsp_o      (rsp),
      .rd_abort_i    (abort)
    );

    // Read-port counts of the unit's traffic on this band.
    always @(posedge clk) begin : count_reads
      if (rst_band_n && acq_rd_req_valid[b] && acq_rd_req_ready[b]) begin
        acq_bursts_o[b] <= acq_bursts_o[b] + 32'd1;
      end
      if (rst_band_n && acq_rd_abort[b]) begin
        acq_aborts_o[b] <= acq_aborts_o[b] + 32'd1;
      end
      if (rst_band_n && acq_rd_rsp_valid[b] && acq_rd_rsp_ready[b]) begin
        acq_groups_o[b] <= acq_groups_o[b] + 32'd1;
        if (acq_rd_rsp[b].status != SbufOk) begin
          acq_groups_bad_o[b] <= acq_groups_bad_o[b] + 32'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Channel states and handover stand-ins
  // ---------------------------------------------------------------------------------------------
  chan_state_e [NC-1:0]           chan_state_q;
  logic                           state_load_q;
  logic        [NL-1:0]           ho_cmd_valid;
  logic        [NL-1:0]           ho_cmd_ready;
  host_cmd_t                      ho_cmd;
  logic        [NL-1:0]           ho_cmd_done;
  logic        [NL-1:0]           ho_cmd_refused;
  logic        [NL-1:0]           grant_first;
  chan_idx_t   [NL-1:0]           grant_chan;
  logic        [NL-1:0][NLoc-1:0] dut_pool;
  chan_state_e [NL-1:0][NLoc-1:0] dut_chan_state;
  logic        [NC-1:0]           pool;
  logic        [NL-1:0]           st_wr;
  chan_idx_t   [NL-1:0]           st_wr_chan;
  chan_state_e [NL-1:0]           st_wr_state;

  // Local channel k of lane l is channel k NL + l.
  always_comb begin : chan_maps
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned k = 0; k < NLoc; k++) begin
        pool[k*NL+l]         = dut_pool[l][k];
        dut_chan_state[l][k] = chan_state_q[k*NL+l];
      end
    end
  end

  // The test's load and the stand-ins' updates; an update wins over a load in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin : chan_states
    if (!rst_n) begin
      chan_state_q <= chan_state_set_i;
      state_load_q <= chan_state_load_i;
    end else begin
      state_load_q <= chan_state_load_i;
      if (chan_state_load_i != state_load_q) begin
        chan_state_q <= chan_state_set_i;
      end
      for (int unsigned l = 0; l < NL; l++) begin
        if (st_wr[l]) begin
          chan_state_q[st_wr_chan[l]] <= st_wr_state[l];
        end
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : gen_lane
    acg_tb_acq_sched_stub #(
      .host_cmd_t (host_cmd_t),
      .NumChannels(NC),
      .NumLanes   (NL),
      .Lane       (l)
    ) u_sched_stub (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle_o),
      .cmd_valid_i   (ho_cmd_valid[l]),
      .cmd_ready_o   (ho_cmd_ready[l]),
      .cmd_i         (ho_cmd),
      .done_o        (ho_cmd_done[l]),
      .refused_o     (ho_cmd_refused[l]),
      .grant_first_o (grant_first[l]),
      .grant_chan_o  (grant_chan[l]),
      .ready_delay_i (ho_ready_delay_i),
      .answer_delay_i(ho_answer_delay_i),
      .grant_delay_i (ho_grant_delay_i),
      .refuse_i      (ho_refuse_i),
      .cfg_error_i   (ho_cfg_error_i),
      .pool_i        (pool),
      .state_i       (chan_state_q),
      .st_wr_o       (st_wr[l]),
      .st_wr_chan_o  (st_wr_chan[l]),
      .st_wr_state_o (st_wr_state[l])
    );
  end

  always @(posedge clk) begin : count_handover
    if (rst_n) begin
      ho_cmd_count_o    <= ho_cmd_count_o + 32'($countones(ho_cmd_valid & ho_cmd_ready));
      ho_answer_count_o <= ho_answer_count_o + 32'($countones(ho_cmd_done | ho_cmd_refused));
      ho_grant_count_o  <= ho_grant_count_o + 32'($countones(grant_first));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register port: one access at a time, taken from the test ports when reg_go_i toggles
  // ---------------------------------------------------------------------------------------------
  logic     go_q;
  logic     reg_busy_q;
  logic     reg_req_valid;
  reg_req_t reg_req;
  logic     reg_rsp_valid;
  reg_rsp_t reg_rsp;

  always_ff @(posedge clk or negedge rst_n) begin : reg_port
    if (!rst_n) begin
      go_q          <= reg_go_i;
      reg_busy_q    <= 1'b0;
      reg_req_valid <= 1'b0;
      reg_req       <= '0;
    end else begin
      go_q          <= reg_go_i;
      reg_req_valid <= 1'b0;
      if (reg_go_i != go_q) begin
        reg_req_valid <= 1'b1;
        reg_busy_q <= 1'b1;
        reg_req <= '{
          addr: reg_addr_i,
          write: reg_write_i,
          wdata: reg_wdata_i,
          wstrb: reg_wstrb_i
        };
      end else if (reg_rsp_valid) begin
        reg_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : reg_answers
    if (rst_n && reg_rsp_valid && reg_busy_q) begin
      reg_done_count_o <= reg_done_count_o + 32'd1;
      reg_rdata_o      <= reg_rsp.rdata;
      reg_error_o      <= reg_rsp.error;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------------
  logic        dma_rd_req_valid;
  dma_rd_req_t dma_rd_req;
  dma_rd_rsp_t dma_rd_rsp;
  logic        dma_rd_rsp_ready;
  logic        map_valid;
  logic        map_ready;
  rec_beat_t   map_beat;
  logic        evt_job_done;
  logic        evt_error;
  logic        idle;

  assign dma_rd_rsp = '{
      data: dma_rd_rsp_data_i,
      resp: dma_rd_rsp_resp_i,
      last: dma_rd_rsp_last_i
    };

  acg_acq #(
    .Cfg          (Cfg),
    .band_status_t(band_status_t),
    .sbuf_rd_req_t(sbuf_rd_req_t),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
    .dma_rd_req_t (dma_rd_req_t),
    .dma_rd_rsp_t (dma_rd_rsp_t),
    .rec_beat_t   (rec_beat_t),
    .host_cmd_t   (host_cmd_t),
    .chan_idx_t   (chan_idx_t),
    .reg_req_t    (reg_req_t),
    .reg_rsp_t    (reg_rsp_t)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .band_status_i     (band_status),
    .rd_req_valid_o    (acq_rd_req_valid),
    .rd_req_ready_i    (acq_rd_req_ready),
    .rd_req_o          (acq_rd_req),
    .rd_rsp_valid_i    (acq_rd_rsp_valid),
    .rd_rsp_ready_o    (acq_rd_rsp_ready),
    .rd_rsp_i          (acq_rd_rsp),
    .rd_abort_o        (acq_rd_abort),
    .dma_rd_req_valid_o(dma_rd_req_valid),
    .dma_rd_req_ready_i(dma_rd_req_ready_i),
    .dma_rd_req_o      (dma_rd_req),
    .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
    .dma_rd_rsp_ready_o(dma_rd_rsp_ready),
    .dma_rd_rsp_i      (dma_rd_rsp),
    .map_valid_o       (map_valid),
    .map_ready_i       (map_ready),
    .map_o             (map_beat),
    .ho_cmd_valid_o    (ho_cmd_valid),
    .ho_cmd_ready_i    (ho_cmd_ready),
    .ho_cmd_o          (ho_cmd),
    .ho_cmd_done_i     (ho_cmd_done),
    .ho_cmd_refused_i  (ho_cmd_refused),
    .chan_state_i      (dut_chan_state),
    .ho_pool_o         (dut_pool),
    .grant_first_i     (grant_first),
    .grant_chan_i      (grant_chan),
    .reg_req_valid_i   (reg_req_valid),
    .reg_req_i         (reg_req),
    .reg_rsp_valid_o   (reg_rsp_valid),
    .reg_rsp_o         (reg_rsp),
    .evt_job_done_o    (evt_job_done),
    .evt_error_o       (evt_error),
    .idle_o            (idle),
    // Quiesce drain of power control: not driven by the unit's tests.
    .drain_i           (1'b0)
  );

  acg_tb_acq_checker #(
    .MapBits (1 + AxiDataWidth),
    .DmaBits ($bits(dma_rd_req_t)),
    .CmdBits ($bits(host_cmd_t)),
    .NumLanes(NL)
  ) u_checker (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .map_valid_i    (map_valid || chk_plant_valid_i),
    .map_ready_i    (map_ready),
    .map_i          (map_beat),
    .dma_req_valid_i(dma_rd_req_valid),
    .dma_req_ready_i(dma_rd_req_ready_i),
    .dma_req_i      (dma_rd_req),
    .ho_valid_i     (ho_cmd_valid),
    .ho_ready_i     (ho_cmd_ready),
    .ho_cmd_i       (ho_cmd),
    .ho_done_i      (ho_cmd_done),
    .ho_refused_i   (ho_cmd_refused),
    .reg_req_valid_i(reg_req_valid),
    .reg_rsp_valid_i(reg_rsp_valid)
  );

  // ---------------------------------------------------------------------------------------------
  // Map sink: random ready, every beat logged, records and job-done records counted
  // ---------------------------------------------------------------------------------------------
  logic [31:0] rand_q;
  logic [31:0] rand_d;
  logic        rec_first_q;  // the next beat opens a record
  logic        rec_job_q;  // the open record is a job-done record
  int          map_fd;

  initial begin : open_map_log
    map_fd = $fopen("acq_map.log", "w");
  end

  always_comb begin : next_rand
    rand_d = rand_q ^ (rand_q << 13);
    rand_d = rand_d ^ (rand_d >> 17);
    rand_d = rand_d ^ (rand_d << 5);
  end

  assign map_ready = (rand_q % 32'd100) >= 32'(map_stall_pct_i);

  always_ff @(posedge clk or negedge rst_n) begin : map_sink
    if (!rst_n) begin
      rand_q      <= (map_seed_i == '0) ? 32'h1234_5678 : map_seed_i;
      rec_first_q <= 1'b1;
      rec_job_q   <= 1'b0;
    end else begin
      rand_q <= rand_d;
      if (map_valid && map_ready) begin
        rec_first_q <= map_beat.last;
        if (rec_first_q) begin
          rec_job_q <= (map_beat.data[7:0] == RecJobDone);
        end
      end
    end
  end

  always @(posedge clk) begin : map_count
    if (rst_n && map_valid && map_ready) begin
      $fdisplay(map_fd, "%0d %0d %h", cycle_o, map_beat.last, map_beat.data);
      map_beat_count_o <= map_beat_count_o + 32'd1;
      if (map_beat.last) begin
        $fflush(map_fd);
        map_rec_count_o <= map_rec_count_o + 32'd1;
        if (rec_first_q ? (map_beat.data[7:0] == RecJobDone) : rec_job_q) begin
          map_job_count_o <= map_job_count_o + 32'd1;
        end
      end
    end
    if (rst_n && map_valid && !map_ready) begin
      map_stall_count_o <= map_stall_count_o + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin : count_events
    if (rst_n && evt_job_done) begin
      evt_job_done_count_o <= evt_job_done_count_o + 32'd1;
      evt_job_done_cycle_o <= cycle_o;
    end
    if (rst_n && evt_error) begin
      evt_error_count_o <= evt_error_count_o + 32'd1;
      evt_error_cycle_o <= cycle_o;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Design outputs towards the test, delayed (see the header)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  dma_rd_req_valid;
    dma_rd_req_t           dma_rd_req;
    logic                  dma_rd_rsp_ready;
    logic                  idle;
    logic [NC-1:0]         pool;
    chan_state_e [NC-1:0]  chan_state;
    band_status_t [NB-1:0] band_status;
  } dut_out_t;

  dut_out_t dut_out;
  dut_out_t dut_out_dly;

  assign dut_out = '{
      dma_rd_req_valid: dma_rd_req_valid,
      dma_rd_req: dma_rd_req,
      dma_rd_rsp_ready: dma_rd_rsp_ready,
      idle: idle,
      pool: pool,
      chan_state: chan_state_q,
      band_status: band_status
    };

  assign #(OutputDelayPs * 1ps) dut_out_dly = dut_out;

  assign dma_rd_req_valid_o = dut_out_dly.dma_rd_req_valid;
  assign dma_rd_req_addr_o = dut_out_dly.dma_rd_req.addr;
  assign dma_rd_req_beats_o = dut_out_dly.dma_rd_req.beats;
  assign dma_rd_rsp_ready_o = dut_out_dly.dma_rd_rsp_ready;
  assign idle_o = dut_out_dly.idle;
  assign ho_pool_o = dut_out_dly.pool;
  assign chan_state_o = dut_out_dly.chan_state;
  assign band_status_o = dut_out_dly.band_status;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_delay, (OutputDelayPs > 0) && (OutputDelayPs < 1000))
  `ACG_ASSERT_INIT(check_word_bits, $bits(sbuf_word_t) == WordBits)
  `ACG_ASSERT_INIT(check_beat_bits, $bits(rec_beat_t) == AxiDataWidth + 1)

endmodule
