// Register block 0x02000 + 0x40 b: band b.
//
// Function: BAND_CTRL (read/write level to the front end as band_ctrl_o; the front end acts on
// the enable edges); BAND_STATUS with the running bit and four sticky bits kept here, set by
// the front end's one-cycle events (configuration refused, stopped by FIFO overflow, stopped by
// a reset of its port, stopped by a quiesce) and cleared by writing one (an event in the same
// cycle wins); WR_IDX read LO then HI through a holding register per band.
// evt_band_refused_o is the OR of the bands' refusal events.
// Latency: sticky bits set one cycle after the event; evt_band_refused_o is combinational.
// Access: executes when exec_i is high; bands beyond num_bands, unmapped offsets and writes to
// WR_IDX are refused. Handshakes: none.
// The block port list and decode shape (offset case, refusal, access strobes) are common to
// every acg_regs_* block; the registers, instance split and side effects are this block's own.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_regs_band #(
  parameter  acg_pkg::acg_cfg_t Cfg           = acg_pkg::AcgCfgDefault,
  parameter  type               band_status_t = logic,                   // sample-buffer status
  localparam int unsigned       NumBands      = Cfg.num_bands
) (
  input  logic                               clk_i,              // core clock
  input  logic                               rst_ni,             // core reset
  // Register access
  input  logic                               sel_i,              // access for this block
  input  logic                               exec_i,             // it executes this cycle
  input  logic                [        11:0] addr_i,             // byte offset in the region
  input  logic                               write_i,            // write (else read)
  input  logic                [        31:0] wdata_i,            // write data
  output logic                               stall_o,            // the access must wait
  output logic                               error_o,            // refused (SLVERR)
  output logic                [        31:0] rdata_o,            // read data
  // Bands
  output acg_pkg::band_ctrl_t [NumBands-1:0] band_ctrl_o,        // BAND_CTRL
  input  acg_pkg::band_evt_t  [NumBands-1:0] band_evt_i,         // running, events
  input  band_status_t        [NumBands-1:0] band_status_i,      // write index
  output logic                               evt_band_refused_o  // an enable was refused
);

  import acg_pkg::*;

  // Register offsets within a band's 64 bytes.
  localparam logic [5:0] OffCtrl = 6'h00;
  localparam logic [5:0] OffStatus = 6'h04;
  localparam logic [5:0] OffWrIdxLo = 6'h08;
  localparam logic [5:0] OffWrIdxHi = 6'h0C;

  // BAND_CTRL and BAND_STATUS bits.
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlPortLsb = 4;
  localparam int unsigned StRunning = 0;
  localparam int unsigned StRefused = 1;
  localparam int unsigned StOverflowStop = 2;
  localparam int unsigned StPortResetStop = 3;
  localparam int unsigned StQuiesceStop = 4;

  localparam int unsigned HiWidth = SampleIdxWidth - 32;
  localparam int unsigned BandIdxWidth = (NumBands > 1) ? $clog2(NumBands) : 1;

  typedef logic [BandIdxWidth-1:0] band_idx_t;

  logic      [         5:0]              band;
  logic      [         5:0]              offset;
  logic                                  band_ok;
  band_idx_t                             band_idx;
  logic                                  ctrl_write;
  logic                                  status_write;
  logic                                  wr_idx_lo_read;
  logic      [NumBands-1:0]              refused_q;
  logic      [NumBands-1:0]              overflow_stop_q;
  logic      [NumBands-1:0]              port_reset_stop_q;
  logic      [NumBands-1:0]              quiesce_stop_q;
  logic      [NumBands-1:0][HiWidth-1:0] wr_idx_hi;
  logic      [NumBands-1:0]              refused_evt;

  assign band     = addr_i[11:6];
  assign offset   = addr_i[5:0];
  assign band_ok  = (32'(band) < NumBands);
  assign band_idx = band_ok ? BandIdxWidth'(band) : '0;
  assign stall_o  = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Decode and read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin : read_decode
    error_o = !band_ok;
    rdata_o = '0;
    case (offset)
      OffCtrl: begin
        rdata_o[CtrlEnable]     = band_ctrl_o[band_idx].enable;
        rdata_o[CtrlPortLsb+:2] = band_ctrl_o[band_idx].port;
      end
      OffStatus: begin
        rdata_o[StRunning]       = band_evt_i[band_idx].running;
        rdata_o[StRefused]       = refused_q[band_idx];
        rdata_o[StOverflowStop]  = overflow_stop_q[band_idx];
        rdata_o[StPortResetStop] = port_reset_stop_q[band_idx];
        rdata_o[StQuiesceStop]   = quiesce_stop_q[band_idx];
      end
      OffWrIdxLo: begin
        rdata_o = band_status_i[band_idx].wr_idx[31:0];
        error_o = error_o || write_i;
      end
      OffWrIdxHi: begin
        rdata_o = 32'(wr_idx_hi[band_idx]);
        error_o = error_o || write_i;
      end
      default: begin
        error_o = 1'b1;
      end
    endcase
    error_o = error_o && sel_i;
  end

  always_comb begin : access_strobes
    ctrl_write     = exec_i && !error_o && write_i && (offset == OffCtrl);
    status_write   = exec_i && !error_o && write_i && (offset == OffStatus);
    wr_idx_lo_read = exec_i && !error_o && !write_i && (offset == OffWrIdxLo);
  end

  // ---------------------------------------------------------------------------------------------
  // Per-band registers
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NumBands; b++) begin : gen_band
    logic                     hit;
    band_ctrl_t               ctrl_d;
    band_ctrl_t               ctrl_q;
    logic                     refused_d;
    logic                     overflow_stop_d;
    logic                     port_reset_stop_d;
    logic                     quiesce_stop_d;
    logic       [HiWidth-1:0] wr_idx_hi_q;

    assign hit = band_ok && (band_idx == BandIdxWidth'(b));

    always_comb begin : sticky_status
      ctrl_d.enable     = wdata_i[CtrlEnable];
      ctrl_d.port       = wdata_i[CtrlPortLsb+:2];
      refused_d         = refused_q[b];
      overflow_stop_d   = overflow_stop_q[b];
      port_reset_stop_d = port_reset_stop_q[b];
      quiesce_stop_d    = quiesce_stop_q[b];
      if (status_write && hit) begin
        refused_d         = refused_d && !wdata_i[StRefused];
        overflow_stop_d   = overflow_stop_d && !wdata_i[StOverflowStop];
        port_reset_stop_d = port_reset_stop_d && !wdata_i[StPortResetStop];
        quiesce_stop_d    = quiesce_stop_d && !wdata_i[StQuiesceStop];
      end
      refused_d         = refused_d || band_evt_i[b].cfg_refused;
      overflow_stop_d   = overflow_stop_d || band_evt_i[b].overflow_stop;
      port_reset_stop_d = port_reset_stop_d || (band_evt_i[b].stop == BandStopPortReset);
      quiesce_stop_d    = quiesce_stop_d || (band_evt_i[b].stop == BandStopQuiesce);
    end

    `ACG_FFL(ctrl_q, ctrl_d, ctrl_write && hit, '0, clk_i, rst_ni)
    `ACG_FF(refused_q[b], refused_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(overflow_stop_q[b], overflow_stop_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(port_reset_stop_q[b], port_reset_stop_d, 1'b0, clk_i, rst_ni)
    `ACG_FF(quiesce_stop_q[b], quiesce_stop_d, 1'b0, clk_i, rst_ni)
    `ACG_FFL(wr_idx_hi_q, band_status_i[b].wr_idx[SampleIdxWidth-1:32], wr_idx_lo_read && hit, '0,
             clk_i, rst_ni)

    assign band_ctrl_o[b] = ctrl_q;
    assign wr_idx_hi[b]   = wr_idx_hi_q;
    assign refused_evt[b] = band_evt_i[b].cfg_refused;
  end

  assign evt_band_refused_o = |refused_evt;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(exec_selected, exec_i |-> sel_i, clk_i, rst_ni)
  for (genvar b = 0; b < NumBands; b++) begin : gen_check_band
    `ACG_ASSERT(events_known, !$isunknown(
                {band_evt_i[b].cfg_refused, band_evt_i[b].overflow_stop, band_evt_i[b].stop}),
                clk_i, rst_ni)
    // Set wins over clear.
    `ACG_ASSERT(refused_sticky, band_evt_i[b].cfg_refused |=> refused_q[b], clk_i, rst_ni)
    `ACG_ASSERT(overflow_sticky, band_evt_i[b].overflow_stop |=> overflow_stop_q[b], clk_i, rst_ni)
    `ACG_ASSERT(port_reset_sticky, band_evt_i[b].stop == BandStopPortReset |=> port_reset_stop_q[b],
                clk_i, rst_ni)
    `ACG_ASSERT(quiesce_sticky, band_evt_i[b].stop == BandStopQuiesce |=> quiesce_stop_q[b], clk_i,
                rst_ni)
  end
`endif

endmodule
