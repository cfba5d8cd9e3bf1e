// Test harness of acg_loop, the tracking-loop engine, in the configuration of the file list
// (ACG_CFG_WEARABLE selects the wearable one).
//
// Function: generates the core clock; the engine's input stream (the lock unit's side) from a
// queue the test fills with push_valid_i (one lock_epoch_t per cycle) and that offers its head
// on epoch_i while release_i is high, with optional gaps before an offer; loop-update sinks per
// lane with random back-pressure (upd_stall_pct_i); a record sink with random back-pressure and
// a minimum spacing of rec_spacing_i cycles between accepted records (record assembly's rate).
// The register port is driven by the test. Every epoch, update and record handshake is written
// to loop_log.txt in the test folder with its cycle number, and counted, so that the test wakes
// once per transfer.
// Checks: acg_tb_loop_checker on the engine's ports (chk_plant_rec_i plants a record valid at
// its input, to prove that it fires); a cycle watchdog.
`include "acg/assertions.svh"

module acg_tb_loop
  import acg_pkg::*;
  import acg_tb_lane_pkg::*;
(
  input  logic               rst_ni,             // reset, active low
  output logic               cfg_wearable_o,     // configuration built
  output logic        [31:0] cycle_o,            // cycles since reset
  input  logic        [31:0] watchdog_cycles_i,  // 0 = no limit
  // Input stream
  input  logic               push_valid_i,       // append push_data_i to the queue
  input  lock_epoch_t        push_data_i,
  input  logic               release_i,          // offer the queued epochs
  input  logic        [ 7:0] gap_pct_i,          // idle before an offer, %
  output logic        [31:0] queued_o,           // epochs queued
  output logic        [31:0] epochs_taken_o,     // epoch handshakes
  output logic        [31:0] release_cycle_o,    // cycle release_i rose
  // Sinks
  input  logic        [ 7:0] upd_stall_pct_i,    // upd_ready low, %
  input  logic        [ 7:0] rec_stall_pct_i,    // rec_ready low, %
  input  logic        [ 7:0] rec_spacing_i,      // cycles between records
  output logic        [31:0] upd_count_o,        // update handshakes
  output logic        [31:0] rec_count_o,        // record handshakes
  // Register window
  input  logic               reg_req_valid_i,    // one-cycle pulse
  input  reg_req_t           reg_req_i,
  output logic               reg_rsp_valid_o,    // one-cycle pulse
  output reg_rsp_t           reg_rsp_o,
  output logic        [31:0] reg_rsp_count_o,    // answers seen
  // Status and checker
  output logic               idle_o,             // the engine's idle_o
  input  logic               chk_plant_rec_i     // ORed into the checker's record valid
);

  localparam int unsigned NL = Cfg.num_lanes;
  localparam int unsigned QueueDepth = 1024;
  localparam int unsigned QueueBits = $clog2(QueueDepth);

  logic clk;
  acg_tb_clk_gen #(.Name("clk")) u_clk_gen (.clk_o(clk));

  assign cfg_wearable_o = (Cfg.num_lanes == 1) && (Cfg.lane_samples == 4);

  // ---- Design under test ---------------------------------------------------------------------
  logic                   epoch_valid;
  logic                   epoch_ready;
  lock_epoch_t            epoch_data;
  logic          [NL-1:0] upd_valid;
  logic          [NL-1:0] upd_ready;
  loop_upd_t     [NL-1:0] upd_data;
  logic                   rec_valid;
  logic                   rec_ready;
  epoch_rec_in_t          rec_data;

  acg_loop #(
    .Cfg           (Cfg),
    .lock_epoch_t  (lock_epoch_t),
    .loop_upd_t    (loop_upd_t),
    .epoch_rec_in_t(epoch_rec_in_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .epoch_valid_i  (epoch_valid),
    .epoch_ready_o  (epoch_ready),
    .epoch_i        (epoch_data),
    .upd_valid_o    (upd_valid),
    .upd_ready_i    (upd_ready),
    .upd_o          (upd_data),
    .rec_valid_o    (rec_valid),
    .rec_ready_i    (rec_ready),
    .rec_o          (rec_data),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i      (reg_req_i),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o      (reg_rsp_o),
    .idle_o         (idle_o)
  );

  // ---- Cycle counter and watchdog --------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) cycle_o <= '0;
    else cycle_o <= cycle_o + 1;
  end

  always_ff @(posedge clk) begin
    if (rst_ni && watchdog_cycles_i != 0 && cycle_o >= watchdog_cycles_i) begin
      $fatal(1, "acg_tb_loop: watchdog: the test did not finish within %0d cycles",
             watchdog_cycles_i);
    end
  end

  // ---- Input stream --------------------------------------------------------------------------
  lock_epoch_t               queue                                              [QueueDepth];
  logic        [QueueBits:0] q_head;
  logic        [QueueBits:0] q_tail;
  logic                      offer_q;  // the head is offered (held until taken)
  logic                      gap_draw;
  logic                      release_q;

  always_ff @(posedge clk) gap_draw <= ($urandom % 100) < gap_pct_i;

  assign epoch_valid = offer_q;
  assign epoch_data  = queue[q_head[QueueBits-1:0]];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      q_head          <= '0;
      q_tail          <= '0;
      offer_q         <= 1'b0;
      release_q       <= 1'b0;
      queued_o        <= '0;
      epochs_taken_o  <= '0;
      release_cycle_o <= '0;
    end else begin
      release_q <= release_i;
      if (release_i && !release_q) release_cycle_o <= cycle_o;
      if (push_valid_i) begin
        if (q_tail - q_head == (QueueBits + 1)'(QueueDepth)) begin
          $fatal(1, "acg_tb_loop: epoch queue full");
        end
        queue[q_tail[QueueBits-1:0]] <= push_data_i;
        q_tail                       <= q_tail + 1'b1;
        queued_o                     <= queued_o + 1;
      end
      if (offer_q && epoch_ready) begin
        q_head         <= q_head + 1'b1;
        offer_q        <= 1'b0;
        epochs_taken_o <= epochs_taken_o + 1;
      end else if (!offer_q && release_i && q_tail != q_head && !gap_draw) begin
        offer_q <= 1'b1;
      end
    end
  end

  // ---- Sinks -----------------------------------------------------------------------------------
  logic [NL-1:0] upd_stall;
  logic          rec_stall;
  logic [   7:0] rec_wait_q;  // cycles since the last record

  always_ff @(posedge clk) begin
    for (int l = 0; l < NL; l++) upd_stall[l] <= ($urandom % 100) < upd_stall_pct_i;
    rec_stall <= ($urandom % 100) < rec_stall_pct_i;
  end

  assign upd_ready = ~upd_stall;
  assign rec_ready = !rec_stall && (rec_wait_q + 8'd1 >= rec_spacing_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wait_q      <= 8'hFE;
      upd_count_o     <= '0;
      rec_count_o     <= '0;
      reg_rsp_count_o <= '0;
    end else begin
      if (rec_valid && rec_ready) rec_wait_q <= '0;
      else if (rec_wait_q != 8'hFE) rec_wait_q <= rec_wait_q + 8'd1;
      if (rec_valid && rec_ready) rec_count_o <= rec_count_o + 1;
      upd_count_o <= upd_count_o + $countones(upd_valid & upd_ready);
      if (reg_rsp_valid_o) reg_rsp_count_o <= reg_rsp_count_o + 1;
    end
  end

  // ---- Log -------------------------------------------------------------------------------------
  // E <cycle> <lock_epoch_t>         epoch taken
  // U <cycle> <lane> <loop_upd_t>    update taken
  // R <cycle> <epoch_rec_in_t>       record taken
  int fd;
  initial fd = $fopen("loop_log.txt", "w");
  final $fclose(fd);

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      if (epoch_valid && epoch_ready) $fwrite(fd, "E %0d %h\n", cycle_o, epoch_data);
      for (int l = 0; l < NL; l++) begin
        if (upd_valid[l] && upd_ready[l]) $fwrite(fd, "U %0d %0d %h\n", cycle_o, l, upd_data[l]);
      end
      if (rec_valid && rec_ready) $fwrite(fd, "R %0d %h\n", cycle_o, rec_data);
      $fflush(fd);
    end
  end

  // ---- Output protocol checker -----------------------------------------------------------------
  acg_tb_loop_checker #(
    .NumLanes(NL),
    .upd_t   (loop_upd_t),
    .rec_t   (epoch_rec_in_t)
  ) u_checker (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .epoch_valid_i  (epoch_valid),
    .epoch_ready_i  (epoch_ready),
    .upd_valid_i    (upd_valid),
    .upd_ready_i    (upd_ready),
    .upd_i          (upd_data),
    .rec_valid_i    (rec_valid || chk_plant_rec_i),
    .rec_ready_i    (rec_ready),
    .rec_i          (rec_data),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_rsp_valid_i(reg_rsp_valid_o)
  );

endmodule
