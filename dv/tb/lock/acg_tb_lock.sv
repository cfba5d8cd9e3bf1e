// Test harness of acg_lock, the lock, C/N0 and bit-sync unit, in the configuration of the file
// list (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core clock; one epoch source per lane, a queue the test fills with
// push_valid_i (one epoch per cycle, any lane) that offers its head on epoch_i[l] while
// release_i is high, with optional random gaps before an offer (gap_pct_i); an output sink with
// random back-pressure (out_stall_pct_i). The register port is driven by the test. Every
// epoch and output handshake and every lock-change event is written to lock_log.txt in the
// test folder with its cycle number, and counted, so that the test wakes once per batch.
// Checks: output valid and payload held until ready, known valids, one register answer per
// request, a cycle watchdog.
`include "acg/assertions.svh"

module acg_tb_lock
  import acg_pkg::*;
  import acg_tb_lane_pkg::*;
(
  input  logic               rst_ni,             // reset, active low
  output logic               cfg_wearable_o,     // configuration built
  output logic        [31:0] cycle_o,            // cycles since reset
  input  logic        [31:0] watchdog_cycles_i,  // 0 = no limit
  // Epoch sources
  input  logic               push_valid_i,       // append push_data_i
  input  logic        [ 7:0] push_lane_i,        // to this lane's queue
  input  epoch_out_t         push_data_i,
  input  logic               release_i,          // offer the queued epochs
  input  logic        [ 7:0] gap_pct_i,          // idle before an offer, %
  output logic        [31:0] queued_o,           // epochs queued, all lanes
  output logic        [31:0] epochs_taken_o,     // epoch handshakes
  output logic        [31:0] queue_free_o,       // free entries of the fullest lane queue
  // Output sink
  input  logic        [ 7:0] out_stall_pct_i,    // out_ready low, %
  output logic        [31:0] out_count_o,        // output handshakes
  output logic        [31:0] evt_count_o,        // evt_lock_o pulses
  output lock_epoch_t        out_data_o,         // the unit's out_o (observation)
  output logic        [31:0] lock_latency_o,     // acg_lock_pkg::LockLatency
  // Register window
  input  logic               reg_req_valid_i,    // one-cycle pulse
  input  reg_req_t           reg_req_i,
  output logic               reg_rsp_valid_o,    // one-cycle pulse
  output reg_rsp_t           reg_rsp_o,
  output logic        [31:0] reg_rsp_count_o,    // answers seen
  output reg_rsp_t           reg_rsp_last_o,     // the last answer, held
  // Status
  output logic               evt_lock_o,         // the unit's lock-change event
  output logic               idle_o              // the unit's idle_o
);

  localparam int unsigned NL = Cfg.num_lanes;
  localparam int unsigned QueueDepth = 2048;
  localparam int unsigned QueueBits = $clog2(QueueDepth);

  logic clk;
  acg_tb_clk_gen #(.Name("clk")) u_clk_gen (.clk_o(clk));

  assign cfg_wearable_o = (Cfg.num_lanes == 1) && (Cfg.lane_samples == 4);
  assign lock_latency_o = 32'(acg_lock_pkg::LockLatency);

  // ---- Design under test ---------------------------------------------------------------------
  logic        [NL-1:0] epoch_valid;
  logic        [NL-1:0] epoch_ready;
  epoch_out_t  [NL-1:0] epoch_data;
  logic                 out_valid;
  logic                 out_ready;
  lock_epoch_t          out_data;

  acg_lock #(
    .Cfg         (Cfg),
    .epoch_out_t (epoch_out_t),
    .lock_epoch_t(lock_epoch_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .epoch_valid_i  (epoch_valid),
    .epoch_ready_o  (epoch_ready),
    .epoch_i        (epoch_data),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready),
    .out_o          (out_data),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .evt_lock_o     (evt_lock_o),
    .idle_o         (idle_o)
  );

  // ---- Cycle counter and watchdog --------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) cycle_o <= '0;
    else cycle_o <= cycle_o + 1;
  end

  always_ff @(posedge clk) begin
    if (rst_ni && watchdog_cycles_i != 0 && cycle_o >= watchdog_cycles_i) begin
      $fatal(1, "acg_tb_lock: watchdog: the test did not finish within %0d cycles",
             watchdog_cycles_i);
    end
  end

  // ---- Epoch sources ---------------------------------------------------------------------------
  epoch_out_t               queue                                                 [NL] [QueueDepth];
  logic       [QueueBits:0] q_head                                                [NL];
  logic       [QueueBits:0] q_tail                                                [NL];
  logic       [     NL-1:0] offer_q;  // lane l offers its head (held until taken)
  logic       [     NL-1:0] gap_draw;
  logic       [QueueBits:0] used_max;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NL; l++) gap_draw[l] <= ($urandom % 100) < gap_pct_i;
  end

  always_comb begin
    used_max = '0;
    for (int l = 0; l < NL; l++) begin
      epoch_valid[l] = offer_q[l];
      epoch_data[l]  = queue[l][q_head[l][QueueBits-1:0]];
      if (q_tail[l] - q_head[l] > used_max) used_max = q_tail[l] - q_head[l];
    end
  end

  assign queue_free_o = 32'(QueueDepth) - 32'(used_max);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NL; l++) begin
        q_head[l] <= '0;
        q_tail[l] <= '0;
      end
      offer_q        <= '0;
      queued_o       <= '0;
      epochs_taken_o <= '0;
    end else begin
      if (push_valid_i) begin
        if (push_lane_i >= 8'(NL)) $fatal(1, "acg_tb_lock: push to lane %0d", push_lane_i);
        queued_o <= queued_o + 1;
      end
      for (int l = 0; l < NL; l++) begin
        if (push_valid_i && push_lane_i == 8'(l)) begin
          if (q_tail[l] - q_head[l] == (QueueBits + 1)'(QueueDepth)) begin
            $fatal(1, "acg_tb_lock: epoch queue of lane %0d full", l);
          end
          queue[l][q_tail[l][QueueBits-1:0]] <= push_data_i;
          q_tail[l] <= q_tail[l] + 1'b1;
        end
      end
      for (int l = 0; l < NL; l++) begin
        if (offer_q[l] && epoch_ready[l]) begin
          q_head[l]  <= q_head[l] + 1'b1;
          offer_q[l] <= 1'b0;
        end else if (!offer_q[l] && release_i && q_tail[l] != q_head[l] && !gap_draw[l]) begin
          offer_q[l] <= 1'b1;
        end
      end
      epochs_taken_o <= epochs_taken_o + 32'($countones(offer_q & epoch_ready));
    end
  end

  // ---- Output sink -----------------------------------------------------------------------------
  logic out_stall;

  always_ff @(posedge clk) out_stall <= ($urandom % 100) < out_stall_pct_i;

  assign out_ready  = !out_stall;
  assign out_data_o = out_data;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_o     <= '0;
      evt_count_o     <= '0;
      reg_rsp_count_o <= '0;
      reg_rsp_last_o  <= '0;
    end else begin
      if (reg_rsp_valid_o) reg_rsp_last_o <= reg_rsp_o;
      if (out_valid && out_ready) out_count_o <= out_count_o + 1;
      if (evt_lock_o) evt_count_o <= evt_count_o + 1;
      if (reg_rsp_valid_o) reg_rsp_count_o <= reg_rsp_count_o + 1;
    end
  end

  // ---- Log -------------------------------------------------------------------------------------
  // E <cycle> <lane> <epoch_out_t>   epoch taken
  // O <cycle> <lock_epoch_t>         output taken
  // V <cycle>                        evt_lock_o pulse
  // X <cycle>                        reset released (the first cycle out of reset)
  int   fd;
  logic rst_seen_q;  // reset was released before this cycle
  initial fd = $fopen("lock_log.txt", "w");
  final $fclose(fd);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) rst_seen_q <= 1'b0;
    else rst_seen_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      if (!rst_seen_q) $fwrite(fd, "X %0d\n", cycle_o);
      for (int l = 0; l < NL; l++) begin
        if (epoch_valid[l] && epoch_ready[l]) begin
          $fwrite(fd, "E %0d %0d %h\n", cycle_o, l, epoch_data[l]);
        end
      end
      if (out_valid && out_ready) $fwrite(fd, "O %0d %h\n", cycle_o, out_data);
      if (evt_lock_o) $fwrite(fd, "V %0d\n", cycle_o);
      if (!rst_seen_q || |(epoch_valid & epoch_ready) || (out_valid && out_ready) || evt_lock_o)
      begin
        $fflush(fd);
      end
    end
  end

  // ---- Checks of the DUT's outputs -----------------------------------------------------------
  logic req_open_q;  // a register request waits for its answer

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) req_open_q <= 1'b0;
    else if (reg_req_valid_i) req_open_q <= 1'b1;
    else if (reg_rsp_valid_o) req_open_q <= 1'b0;
  end

`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(out_valid_held, out_valid && !out_ready |=> out_valid, clk, rst_ni)
  `ACG_ASSERT(out_data_stable, out_valid && !out_ready |=> $stable(out_data), clk, rst_ni)
  `ACG_ASSERT(known_valids, !$isunknown
              ({epoch_ready, out_valid, reg_rsp_valid_o, evt_lock_o, idle_o}), clk, rst_ni)
  `ACG_ASSERT(rsp_answers_request, reg_rsp_valid_o |-> req_open_q || reg_req_valid_i, clk, rst_ni)
`endif

endmodule
