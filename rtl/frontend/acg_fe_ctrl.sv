// Front-end band control (core clock): band enable with configuration check and refusal,
// band stop, and the run messages to the ports.
//
// Function: a rising BAND_CTRL.enable checks the source port and its FE_CFG (port index below
// num_ports, supported decimation code, no 4-bit format on a 2-bit port, histogram window code
// <= 12, port not feeding the other band, lower band first when both start in one cycle). A
// refused enable changes nothing and raises cfg_refused; an accepted one starts the band at
// once with a copy of FE_CFG and a new run generation of its port. A falling enable, an
// overflow reported by the band's port for the band's run (also overflow_stop) or a reset of
// the band's port (port_rst_i) stops it, with a one-cycle stop event naming the cause, and so
// does quiesce_stop_i for every running band (enable stays set, as after an overflow). Each
// port's wanted state (run, generation, configuration) is sent as one message through its
// crossing whenever it differs from the last one sent (coalesced while one is in flight); an
// enable accepted meanwhile leaves a restart pending that the next message carries, whatever
// the generation (every message restarts the port). A band is armed (its writer may take
// words) once the crossing has delivered its own start message and is idle with no restart
// pending, so every word of an earlier run has left the FIFO; overflow reports count only then
// (doc/units/frontend.rst). Latency: band running the cycle after the enable edge is seen;
// events are one-cycle pulses a cycle after the cause. Handshakes: messages valid/ready (held
// until taken); snapshots are one-cycle pulses of the crossing.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_fe_ctrl #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBands = Cfg.num_bands
) (
  input  logic                                          clk_i,           // core clock
  input  logic                                          rst_ni,          // core reset
  // Registers
  input  acg_pkg::fe_cfg_t          [NumPorts-1:0]      fe_cfg_i,        // FE_CFG per port
  input  acg_pkg::band_ctrl_t       [NumBands-1:0]      band_ctrl_i,     // BAND_CTRL per band
  input  logic                                          quiesce_stop_i,  // pulse: stop bands
  output acg_pkg::band_evt_t        [NumBands-1:0]      band_evt_o,      // running, events
  output logic                      [NumBands-1:0][5:0] band_decim_o,    // factor D of the band
  // Band writers
  output logic                      [NumBands-1:0]      band_run_o,      // band running
  output logic                      [NumBands-1:0][1:0] band_port_o,     // source port of the band
  output logic                      [NumBands-1:0]      band_armed_o,    // writer may take words
  // Run messages to the ports (core side of each crossing)
  output logic                      [NumPorts-1:0]      msg_valid_o,
  input  logic                      [NumPorts-1:0]      msg_ready_i,     // crossing idle
  output acg_fe_pkg::fe_port_msg_t  [NumPorts-1:0]      msg_o,
  // Port snapshots (core side of each crossing)
  input  logic                      [NumPorts-1:0]      snap_valid_i,    // one-cycle pulse
  input  acg_fe_pkg::fe_port_snap_t [NumPorts-1:0]      snap_i,
  output logic                      [NumPorts-1:0]      ovf_evt_o,       // first overflow of a run
  // Port resets (core clock)
  input  logic                      [NumPorts-1:0]      port_rst_i       // one-cycle: port reset
);

  localparam int unsigned HistWinMax = 12;

  typedef acg_fe_pkg::port_gen_t port_gen_t;
  typedef logic [1:0] port_idx_t;
  typedef logic [5:0] factor_t;

  // Band state
  logic                     [NumBands-1:0] en_prev_q;
  logic                     [NumBands-1:0] en_rise;
  logic                     [NumBands-1:0] en_fall;
  logic                     [NumBands-1:0] cand;  // enable edge with a valid request
  logic                     [NumBands-1:0] accept;
  logic                     [NumBands-1:0] refuse;
  logic                     [NumBands-1:0] ovf_stop;
  logic                     [NumBands-1:0] rst_stop;  // the band's port was reset
  logic                     [NumBands-1:0] q_stop;  // stopped by an accepted quiesce
  acg_pkg::band_stop_e      [NumBands-1:0] stop_d;  // cause of a stop in this cycle
  acg_pkg::band_stop_e      [NumBands-1:0] stop_q;
  logic                     [NumBands-1:0] run_d;
  logic                     [NumBands-1:0] run_q;
  port_idx_t                [NumBands-1:0] port_q;
  port_gen_t                [NumBands-1:0] gen_d;
  port_gen_t                [NumBands-1:0] gen_q;
  factor_t                  [NumBands-1:0] factor_d;
  factor_t                  [NumBands-1:0] factor_q;
  acg_pkg::fe_cfg_t         [NumBands-1:0] req_cfg;  // FE_CFG of the requested port
  logic                     [NumBands-1:0] refused_q;
  logic                     [NumBands-1:0] ovf_stop_q;
  // Port state
  logic                     [NumPorts-1:0] want_run;
  port_gen_t                [NumPorts-1:0] want_gen_d;
  port_gen_t                [NumPorts-1:0] want_gen_q;
  acg_pkg::fe_cfg_t         [NumPorts-1:0] want_cfg_d;
  acg_pkg::fe_cfg_t         [NumPorts-1:0] want_cfg_q;
  logic                     [NumPorts-1:0] msg_load;
  logic                     [NumPorts-1:0] msg_sent;
  logic                     [NumPorts-1:0] msg_valid_d;
  logic                     [NumPorts-1:0] msg_valid_q;
  acg_fe_pkg::fe_port_msg_t [NumPorts-1:0] msg_d;
  acg_fe_pkg::fe_port_msg_t [NumPorts-1:0] msg_q;
  logic                     [NumPorts-1:0] sent_run_q;
  port_gen_t                [NumPorts-1:0] sent_gen_q;
  logic                     [NumPorts-1:0] ovf_seen_d;
  logic                     [NumPorts-1:0] ovf_seen_q;
  logic                     [NumPorts-1:0] ovf_evt;
  logic                     [NumPorts-1:0] restart_d;
  logic                     [NumPorts-1:0] restart_q;  // an accepted start not yet loaded
  logic                     [NumPorts-1:0] port_idle;  // last message delivered, none pending

  // -------------------------------------------------------------------------------------------
  // Enable edges and the configuration check
  // -------------------------------------------------------------------------------------------
  always_comb begin : enable_check
    for (int unsigned b = 0; b < NumBands; b++) begin
      logic      port_ok;
      logic      cfg_ok;
      logic      port_busy;
      port_idx_t req_port;
      req_port   = band_ctrl_i[b].port;
      en_rise[b] = band_ctrl_i[b].enable && !en_prev_q[b];
      en_fall[b] = !band_ctrl_i[b].enable && en_prev_q[b];
      port_ok    = 32'(req_port) < NumPorts;
      req_cfg[b] = fe_cfg_i[0];
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (32'(req_port) == p) begin
          req_cfg[b] = fe_cfg_i[p];
        end
      end
      cfg_ok = (acg_fe_coef_pkg::FirFactor[req_cfg[b].decim] != '0)
            && (32'(req_cfg[b].hist_win) <= HistWinMax)
            && !((req_cfg[b].fmt == acg_pkg::RfFmt4Bit) && (Cfg.port_sample_bits == 2));
      // The port is busy when another band runs on it.
      port_busy = 1'b0;
      for (int unsigned o = 0; o < NumBands; o++) begin
        if ((o != b) && run_q[o] && (port_q[o] == req_port)) begin
          port_busy = 1'b1;
        end
      end
      cand[b] = en_rise[b] && port_ok && cfg_ok && !port_busy;
    end
  end

  // When bands ask for one port in the same cycle, the lowest band takes it.
  always_comb begin : enable_order
    for (int unsigned b = 0; b < NumBands; b++) begin
      accept[b] = cand[b];
      for (int unsigned o = 0; o < b; o++) begin
        if (cand[o] && (band_ctrl_i[o].port == band_ctrl_i[b].port)) begin
          accept[b] = 1'b0;
        end
      end
      refuse[b] = en_rise[b] && !accept[b];
    end
  end

  // -------------------------------------------------------------------------------------------
  // Band run state
  // -------------------------------------------------------------------------------------------
  always_comb begin : band_state
    run_d    = run_q;
    gen_d    = gen_q;
    factor_d = factor_q;
    for (int unsigned b = 0; b < NumBands; b++) begin
      ovf_stop[b] = 1'b0;
      rst_stop[b] = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (run_q[b] && (32'(port_q[b]) == p) && ovf_evt[p] && (snap_i[p].gen == gen_q[b])) begin
          ovf_stop[b] = 1'b1;
        end
        if (run_q[b] && (32'(port_q[b]) == p) && port_rst_i[p]) begin
          rst_stop[b] = 1'b1;
        end
      end
      // A port reset wins over an overflow report of the same cycle: it is the cause shown.
      ovf_stop[b] = ovf_stop[b] && !rst_stop[b];
      q_stop[b]   = run_q[b] && quiesce_stop_i;
      stop_d[b]   = acg_pkg::BandStopNone;
      if (run_q[b] && !accept[b]) begin
        if (rst_stop[b]) begin
          stop_d[b] = acg_pkg::BandStopPortReset;
        end else if (ovf_stop[b]) begin
          stop_d[b] = acg_pkg::BandStopOverflow;
        end else if (en_fall[b]) begin
          stop_d[b] = acg_pkg::BandStopDisable;
        end else if (q_stop[b]) begin
          stop_d[b] = acg_pkg::BandStopQuiesce;
        end
      end
      if (accept[b]) begin
        run_d[b]    = 1'b1;
        factor_d[b] = acg_fe_coef_pkg::FirFactor[req_cfg[b].decim];
        gen_d[b]    = port_gen_t'(0);
        for (int unsigned p = 0; p < NumPorts; p++) begin
          if (32'(band_ctrl_i[b].port) == p) begin
            gen_d[b] = want_gen_q[p] + port_gen_t'(1);
          end
        end
      end else if (en_fall[b] || ovf_stop[b] || rst_stop[b] || q_stop[b]) begin
        run_d[b] = 1'b0;
      end
    end
  end

  for (genvar b = 0; b < NumBands; b++) begin : gen_band_regs
    `ACG_FF(en_prev_q[b], band_ctrl_i[b].enable, 1'b0, clk_i, rst_ni)
    `ACG_FF(run_q[b], run_d[b], 1'b0, clk_i, rst_ni)
    `ACG_FFL(port_q[b], band_ctrl_i[b].port, accept[b], '0, clk_i, rst_ni)
    `ACG_FF(gen_q[b], gen_d[b], '0, clk_i, rst_ni)
    `ACG_FF(factor_q[b], factor_d[b], 6'd1, clk_i, rst_ni)
    `ACG_FF(refused_q[b], refuse[b], 1'b0, clk_i, rst_ni)
    `ACG_FF(ovf_stop_q[b], ovf_stop[b] && !accept[b], 1'b0, clk_i, rst_ni)
    `ACG_FF(stop_q[b], stop_d[b], acg_pkg::BandStopNone, clk_i, rst_ni)
  end

  // -------------------------------------------------------------------------------------------
  // Wanted port state and run messages
  // -------------------------------------------------------------------------------------------
  always_comb begin : port_want
    want_gen_d = want_gen_q;
    want_cfg_d = want_cfg_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      want_run[p] = 1'b0;
      for (int unsigned b = 0; b < NumBands; b++) begin
        if (run_q[b] && (32'(port_q[b]) == p)) begin
          want_run[p] = 1'b1;
        end
        if (accept[b] && (32'(band_ctrl_i[b].port) == p)) begin
          want_gen_d[p] = want_gen_q[p] + port_gen_t'(1);
          want_cfg_d[p] = req_cfg[b];
        end
      end
    end
  end

  // A start accepted for a port stays pending until a message is loaded for the port.
  always_comb begin : restart_pending
    restart_d = restart_q & ~msg_load;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned b = 0; b < NumBands; b++) begin
        if (accept[b] && (32'(band_ctrl_i[b].port) == p)) begin
          restart_d[p] = 1'b1;
        end
      end
    end
  end

  // A start is sent when one is pending, not when the generation differs: the two-bit
  // generation can return to the value sent while a message waits in the crossing.
  always_comb begin : messages
    msg_valid_d = msg_valid_q;
    msg_d       = msg_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      msg_sent[p] = msg_valid_q[p] && msg_ready_i[p];
      msg_load[p]  = !msg_valid_q[p]
                  && ((want_run[p] != sent_run_q[p]) || (want_run[p] && restart_q[p]));
      port_idle[p] = !msg_valid_q[p] && msg_ready_i[p] && !restart_q[p];
      if (msg_load[p]) begin
        msg_valid_d[p] = 1'b1;
        msg_d[p].run   = want_run[p];
        msg_d[p].gen   = want_gen_q[p];
        msg_d[p].cfg   = want_cfg_q[p];
      end else if (msg_sent[p]) begin
        msg_valid_d[p] = 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Overflow reported by a port: once per run generation
  // -------------------------------------------------------------------------------------------
  always_comb begin : overflow
    ovf_seen_d = ovf_seen_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      // A snapshot taken before the port applied the last message arrives before the crossing
      // is idle again; one taken after it belongs to the run of sent_gen_q.
      ovf_evt[p] = snap_valid_i[p] && snap_i[p].overflow && (snap_i[p].gen == sent_gen_q[p])
                && port_idle[p] && !ovf_seen_q[p];
      if (msg_sent[p] && msg_q[p].run) begin
        ovf_seen_d[p] = 1'b0;
      end else if (ovf_evt[p]) begin
        ovf_seen_d[p] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_regs
    `ACG_FF(want_gen_q[p], want_gen_d[p], '0, clk_i, rst_ni)
    `ACG_FF(want_cfg_q[p], want_cfg_d[p], '0, clk_i, rst_ni)
    `ACG_FF(msg_valid_q[p], msg_valid_d[p], 1'b0, clk_i, rst_ni)
    `ACG_FF(msg_q[p], msg_d[p], '0, clk_i, rst_ni)
    `ACG_FFL(sent_run_q[p], msg_q[p].run, msg_sent[p], 1'b0, clk_i, rst_ni)
    `ACG_FFL(sent_gen_q[p], msg_q[p].gen, msg_sent[p], '0, clk_i, rst_ni)
    `ACG_FF(ovf_seen_q[p], ovf_seen_d[p], 1'b0, clk_i, rst_ni)
    `ACG_FF(restart_q[p], restart_d[p], 1'b0, clk_i, rst_ni)
  end

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------
  always_comb begin : outputs
    for (int unsigned b = 0; b < NumBands; b++) begin
      band_evt_o[b].stop          = stop_q[b];
      band_evt_o[b].running       = run_q[b];
      band_evt_o[b].cfg_refused   = refused_q[b];
      band_evt_o[b].overflow_stop = ovf_stop_q[b];
      band_decim_o[b]             = factor_q[b];
      band_run_o[b]               = run_q[b];
      band_port_o[b]              = port_q[b];
      band_armed_o[b]             = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (run_q[b] && (32'(port_q[b]) == p) && sent_run_q[p] && (sent_gen_q[p] == gen_q[b])
            && port_idle[p]) begin
          band_armed_o[b] = 1'b1;
        end
      end
    end
  end

  assign msg_valid_o = msg_valid_q;
  assign msg_o       = msg_q;
  assign ovf_evt_o   = ovf_evt;

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_ports, NumPorts <= 4)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    `ACG_ASSERT(msg_valid_held, msg_valid_o[p] && !msg_ready_i[p] |=> msg_valid_o[p], clk_i, rst_ni)
    `ACG_ASSERT(msg_stable, msg_valid_o[p] && !msg_ready_i[p] |=> $stable(msg_o[p]), clk_i, rst_ni)
  end
  // A port feeds at most one running band.
  if (NumBands > 1) begin : gen_band_checks
    `ACG_ASSERT(port_feeds_one_band, run_q[0] && run_q[1] |-> port_q[0] != port_q[1], clk_i, rst_ni)
  end
  `ACG_ASSERT(band_ctrl_known, !$isunknown(band_ctrl_i), clk_i, rst_ni)
  `ACG_ASSERT(port_rst_known, !$isunknown(port_rst_i), clk_i, rst_ni)
  `ACG_ASSERT(quiesce_stop_known, !$isunknown(quiesce_stop_i), clk_i, rst_ni)
  // A band stops on its port's reset with the event, and has no second cause shown.
  for (genvar b = 0; b < NumBands; b++) begin : gen_stop_checks
    `ACG_ASSERT(
      rst_stop_stops,
      rst_stop[b] && !accept[b] |=> !run_q[b] && (stop_q[b] == acg_pkg::BandStopPortReset), clk_i,
      rst_ni)
    // The overflow event and the stop cause agree; a stop event only for a band that ran.
    `ACG_ASSERT(stop_cause_matches, ovf_stop_q[b] == (stop_q[b] == acg_pkg::BandStopOverflow),
                clk_i, rst_ni)
    `ACG_ASSERT(stop_only_running, (stop_q[b] != acg_pkg::BandStopNone) |-> !run_q[b], clk_i,
                rst_ni)
    // A quiesce stop stops every band that ran; no band runs in the cycle after it.
    `ACG_ASSERT(quiesce_stop_stops, quiesce_stop_i && !accept[b] |=> !run_q[b], clk_i, rst_ni)
  end
  // An accepted start is always sent: a restart stays pending until a message is loaded.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_restart_checks
    `ACG_ASSERT(restart_loaded, restart_q[p] && !msg_valid_q[p] && want_run[p] |-> msg_load[p],
                clk_i, rst_ni)
  end
  `ACG_ASSERT(accept_or_refuse, (accept & refuse) == '0, clk_i, rst_ni)
  // An armed band always runs, and its port is the one the last message started.
  `ACG_ASSERT(armed_running, (band_armed_o & ~run_q) == '0, clk_i, rst_ni)
`endif

endmodule
