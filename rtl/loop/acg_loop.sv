// Tracking-loop engine (doc/units/loop.rst): per closed epoch of every lane, the Costas or
// pilot PLL (CORDIC atan2), the cross/dot FLL and the normalized early-minus-late DLL, the
// FLL-assisted carrier filter and the code filter with host aiding and override, the loop
// update for boundary epoch_idx + 2 into the lane's queue and the epoch record with its
// discriminator fields. Holds the parameter and state RAMs and the register window.
//
// Pipeline (cycle t: epoch_ready_o of the issue): t+1 reads the control parameters and writes
// the epoch into its record-buffer entry; t+2 selects the fingers and the initialization;
// t+3 .. t+3+DiscLatency discriminators; then the filter (FiltLatency). One epoch per cycle,
// no stall: the issue admits an epoch only with a record-buffer entry, an update-queue entry
// and no epoch of its channel in flight.
// Latency: issue to upd_valid_o 3 + DiscLatency + FiltLatency + 1 cycles (empty queue).
// Handshakes: epoch, upd and rec streams valid/ready; epoch_ready_o is combinational from
// epoch_valid_i, epoch_i.chan and registered state. The register window answers each
// reg_req_valid_i pulse with one reg_rsp_valid_o pulse one cycle later. idle_o (from flops):
// no epoch in the pipeline, record buffer or queues, no register command busy.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_loop #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type epoch_out_t = acg_loop_pkg::epoch_out_t,  // lane -> engine
  parameter type loop_upd_t = acg_loop_pkg::loop_upd_t,  // engine -> lane
  parameter type epoch_rec_in_t = acg_loop_pkg::epoch_rec_in_t,  // engine -> record assembly
  parameter type chan_idx_t = acg_loop_pkg::chan_idx_t,  // global channel index
  parameter type reg_req_t = acg_pkg::reg_req_t,  // register access
  parameter type reg_rsp_t = acg_pkg::reg_rsp_t,  // register answer
  parameter int unsigned RecDepth = 16,  // record-buffer entries
  parameter int unsigned UpdDepth = 8,  // update-queue entries
  localparam int unsigned NL = Cfg.num_lanes
) (
  input  logic                   clk_i,              // core clock
  input  logic                   rst_ni,             // asynchronous reset, active low
  // Closed epochs from the lanes
  input  logic          [NL-1:0] epoch_valid_i,      // lane l offers an epoch
  output logic          [NL-1:0] epoch_ready_o,      // the engine takes it
  input  epoch_out_t    [NL-1:0] epoch_i,            // the epoch
  // Loop updates to the lanes
  output logic          [NL-1:0] upd_valid_o,        // an update for lane l
  input  logic          [NL-1:0] upd_ready_i,        // lane l stores it
  output loop_upd_t     [NL-1:0] upd_o,              // channel, target epoch, words
  output logic          [NL-1:0] upd_stored_o,       // upd handshake of lane l
  output chan_idx_t     [NL-1:0] upd_stored_chan_o,  // its channel
  // Records to record assembly
  output logic                   rec_valid_o,        // an epoch record
  input  logic                   rec_ready_i,        // record assembly takes it
  output epoch_rec_in_t          rec_o,              // epoch and loop fields
  // Register window 0x0A000 .. 0x0AFFF
  input  logic                   reg_req_valid_i,    // access, one-cycle pulse
  input  reg_req_t               reg_req_i,
  output logic                   reg_rsp_valid_o,    // answer, one-cycle pulse
  output reg_rsp_t               reg_rsp_o,
  // Status
  output logic                   idle_o              // nothing in flight, queued or commanded
);

  import acg_loop_pkg::loop_ctrl_t;
  import acg_loop_pkg::loop_prof_t;
  import acg_loop_pkg::loop_aid_t;
  import acg_loop_pkg::loop_ovr_t;
  import acg_loop_pkg::loop_state_t;
  import acg_loop_pkg::loop_ref_t;
  import acg_loop_pkg::loop_coef_table_t;

  localparam int unsigned NC = Cfg.num_channels;
  localparam int unsigned NF = Cfg.num_fingers;
  localparam int unsigned ChanWidth = $clog2(NC);
  localparam int unsigned MaxFingers = acg_pkg::MaxFingers;
  localparam int unsigned LaneWidth = (NL > 1) ? $clog2(NL) : 1;
  localparam int unsigned SlotWidth = $clog2(RecDepth);
  localparam int unsigned AccWidth = acg_pkg::AccWidth;
  localparam int unsigned ErrWidth = acg_loop_pkg::ErrWidth;
  localparam int unsigned RateWidth = acg_loop_pkg::RateWidth;
  localparam int unsigned EpochWidth = acg_pkg::EpochIdxWidth;
  localparam int unsigned EpochLsbWidth = acg_loop_pkg::RefEpochWidth;
  localparam int unsigned DiscLatency = acg_loop_pkg::DiscLatency;
  localparam int unsigned FiltLatency = acg_loop_pkg::FiltLatency;
  localparam int unsigned NumGroups = acg_loop_pkg::NumGroups;

  typedef logic [ChanWidth-1:0] chan_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [ErrWidth-1:0] err_t;

  // ---------------------------------------------------------------------------------------------
  // Issue (cycle t)
  // ---------------------------------------------------------------------------------------------
  logic  [       NL-1:0][ChanWidth-1:0] epoch_chan;
  logic                                 issue_valid;
  lane_t                                issue_lane;
  chan_t                                issue_chan;
  logic  [SlotWidth-1:0]                issue_slot;
  logic                                 issue_state_valid;
  logic                                 issue_ctrl_valid;
  logic                                 ctrl_set;
  logic                                 retire_valid;
  chan_t                                retire_chan;
  logic                                 rec_release;
  logic  [       NL-1:0]                upd_pop;
  logic  [       NL-1:0]                upd_skip;
  logic                                 block;
  logic                                 state_clr;
  logic                                 rb_state_valid;
  logic                                 pipe_empty;
  logic                                 out_idle;
  chan_t                                cmd_chan;

  for (genvar lane = 0; lane < NL; lane++) begin : gen_epoch_chan
    assign epoch_chan[lane] = epoch_i[lane].chan;
  end

  acg_loop_issue #(
    .Cfg     (Cfg),
    .RecDepth(RecDepth),
    .UpdDepth(UpdDepth)
  ) u_issue (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .epoch_valid_i      (epoch_valid_i),
    .epoch_chan_i       (epoch_chan),
    .epoch_ready_o      (epoch_ready_o),
    .issue_valid_o      (issue_valid),
    .issue_lane_o       (issue_lane),
    .issue_chan_o       (issue_chan),
    .issue_slot_o       (issue_slot),
    .issue_state_valid_o(issue_state_valid),
    .issue_ctrl_valid_o (issue_ctrl_valid),
    .retire_valid_i     (retire_valid),
    .retire_chan_i      (retire_chan),
    .rec_release_i      (rec_release),
    .upd_pop_i          (upd_pop),
    .upd_skip_i         (upd_skip),
    .block_i            (block),
    .state_clr_i        (state_clr),
    .state_clr_chan_i   (cmd_chan),
    .ctrl_set_i         (ctrl_set),
    .ctrl_set_chan_i    (cmd_chan),
    .rb_chan_i          (cmd_chan),
    .rb_state_valid_o   (rb_state_valid),
    .pipe_empty_o       (pipe_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Cycle t+1: the issued epoch registered; control RAM read; record-buffer write
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    chan_t                chan;
    lane_t                lane;
    logic [SlotWidth-1:0] slot;
    logic                 state_valid;
    logic                 ctrl_valid;
  } iss_t;

  iss_t       iss_d;
  iss_t       iss1_q;
  logic       iss1_valid_q;
  epoch_out_t epoch1_q;

  assign iss_d.chan        = issue_chan;
  assign iss_d.lane        = issue_lane;
  assign iss_d.slot        = issue_slot;
  assign iss_d.state_valid = issue_state_valid;
  assign iss_d.ctrl_valid  = issue_ctrl_valid;

  `ACG_FF(iss1_valid_q, issue_valid, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(iss1_q, iss_d, issue_valid, clk_i)
  `ACG_FFLNR(epoch1_q, epoch_i[issue_lane], issue_valid, clk_i)

  // Register command and RAM read data (RAMs below).
  logic                        cmd_wr;
  logic        [NumGroups-1:0] cmd_wr_groups;
  logic                        cmd_rd;
  loop_ctrl_t                  cmd_ctrl;
  loop_prof_t                  cmd_prof;
  loop_aid_t                   cmd_aid;
  loop_ovr_t                   cmd_ovr;
  loop_ctrl_t                  ctrl_rd_data;
  loop_prof_t                  prof_rd_data;
  loop_aid_t                   aid_rd_data;
  loop_ovr_t                   ovr_rd_data;
  loop_state_t                 st_rd_data;
  loop_ref_t                   ref_rd_data;

  // ---------------------------------------------------------------------------------------------
  // Cycle t+2: finger selection and initialization
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    chan_t                 chan;
    lane_t                 lane;
    acg_pkg::chan_gen_t    gen;
    logic [EpochWidth-1:0] epoch_idx;
    logic                  init;
    logic                  partial;
    logic                  overrun;
    logic                  pilot;
    logic                  enable;
    logic                  host_override;
    logic [RateWidth-1:0]  code_rate;
    logic [RateWidth-1:0]  carr_rate;
    acc_t                  ip;
    acc_t                  qp;
    acc_t                  ie;
    acc_t                  qe;
    acc_t                  il;
    acc_t                  ql;
  } sel_t;

  // The fields of the epoch the pipeline uses; the whole epoch waits in the record buffer.
  typedef struct packed {
    chan_t                       chan;
    lane_t                       lane;
    acg_pkg::chan_gen_t          gen;
    logic                        state_valid;
    logic                        ctrl_valid;
    logic [EpochWidth-1:0]       epoch_idx;
    logic                        partial;
    logic                        overrun;
    logic                        shadow_host;
    logic [RateWidth-1:0]        code_rate;
    logic [RateWidth-1:0]        carr_rate;
    logic [NF-1:0][AccWidth-1:0] acc_i;
    logic [NF-1:0][AccWidth-1:0] acc_q;
  } ep_t;

  ep_t  ep_d;
  ep_t  ep2_q;
  logic ep2_valid_q;
  sel_t sel_d;
  sel_t sel3_q;
  logic sel3_valid_q;

  always_comb begin : epoch_fields
    ep_d.chan        = iss1_q.chan;
    ep_d.lane        = iss1_q.lane;
    ep_d.gen         = epoch1_q.gen;
    ep_d.state_valid = iss1_q.state_valid;
    ep_d.ctrl_valid  = iss1_q.ctrl_valid;
    ep_d.epoch_idx   = epoch1_q.epoch_idx;
    ep_d.partial     = epoch1_q.flags.partial;
    ep_d.overrun     = epoch1_q.flags.overrun;
    ep_d.shadow_host = epoch1_q.flags.shadow_host;
    ep_d.code_rate   = epoch1_q.code_rate;
    ep_d.carr_rate   = epoch1_q.carr_rate;
    for (int unsigned finger = 0; finger < NF; finger++) begin
      ep_d.acc_i[finger] = epoch1_q.acc_i[finger];
      ep_d.acc_q[finger] = epoch1_q.acc_q[finger];
    end
  end

  `ACG_FF(ep2_valid_q, iss1_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(ep2_q, ep_d, iss1_valid_q, clk_i)

  always_comb begin : finger_select
    acc_t [MaxFingers-1:0] acc_i;
    acc_t [MaxFingers-1:0] acc_q;
    logic                  enable;
    logic                  host_override;
    // Control parameters never written since reset read as disabled.
    enable = ep2_q.ctrl_valid && ctrl_rd_data.enable;
    host_override = ep2_q.ctrl_valid && ctrl_rd_data.host_override;
    sel_d.chan = ep2_q.chan;
    sel_d.lane = ep2_q.lane;
    sel_d.gen = ep2_q.gen;
    sel_d.epoch_idx = ep2_q.epoch_idx;
    sel_d.partial = ep2_q.partial;
    sel_d.overrun = ep2_q.overrun;
    sel_d.pilot = ctrl_rd_data.pilot;
    sel_d.enable = enable;
    sel_d.host_override = host_override;
    sel_d.code_rate = ep2_q.code_rate;
    sel_d.carr_rate = ep2_q.carr_rate;
    sel_d.init      = !ep2_q.state_valid || (ep2_q.epoch_idx == '0) || ep2_q.shadow_host
                   || !enable || host_override;
    // A finger index reaches NF only in never-written parameters (a WRITE of the control
    // group refuses it); such an index selects zero.
    acc_i = '0;
    acc_q = '0;
    for (int unsigned finger = 0; finger < NF; finger++) begin
      acc_i[finger] = ep2_q.acc_i[finger];
      acc_q[finger] = ep2_q.acc_q[finger];
    end
    sel_d.ip = acc_i[ctrl_rd_data.fp];
    sel_d.qp = acc_q[ctrl_rd_data.fp];
    sel_d.ie = acc_i[ctrl_rd_data.fe];
    sel_d.qe = acc_q[ctrl_rd_data.fe];
    sel_d.il = acc_i[ctrl_rd_data.fl];
    sel_d.ql = acc_q[ctrl_rd_data.fl];
  end

  `ACG_FF(sel3_valid_q, ep2_valid_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(sel3_q, sel_d, ep2_valid_q, clk_i)

  // ---------------------------------------------------------------------------------------------
  // Cycles t+3 .. t+3+DiscLatency: discriminators, with the filter's fields alongside
  // ---------------------------------------------------------------------------------------------
  logic      ref_rd_req;
  chan_t     ref_rd_addr;
  logic      ref_wr_req;
  chan_t     ref_wr_addr;
  loop_ref_t ref_wr_data;
  logic      disc_valid;
  err_t      err_phase;
  err_t      err_freq;
  err_t      err_code;

  acg_loop_disc #(
    .Cfg(Cfg)
  ) u_disc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (sel3_valid_q),
    .chan_i       (sel3_q.chan),
    .epoch_lsb_i  (sel3_q.epoch_idx[EpochLsbWidth-1:0]),
    .init_i       (sel3_q.init),
    .partial_i    (sel3_q.partial),
    .pilot_i      (sel3_q.pilot),
    .ip_i         (sel3_q.ip),
    .qp_i         (sel3_q.qp),
    .ie_i         (sel3_q.ie),
    .qe_i         (sel3_q.qe),
    .il_i         (sel3_q.il),
    .ql_i         (sel3_q.ql),
    .ref_rd_req_o (ref_rd_req),
    .ref_rd_addr_o(ref_rd_addr),
    .ref_rd_data_i(ref_rd_data),
    .ref_wr_req_o (ref_wr_req),
    .ref_wr_addr_o(ref_wr_addr),
    .ref_wr_data_o(ref_wr_data),
    .valid_o      (disc_valid),
    .err_phase_o  (err_phase),
    .err_freq_o   (err_freq),
    .err_code_o   (err_code)
  );

  typedef struct packed {
    chan_t                 chan;
    lane_t                 lane;
    acg_pkg::chan_gen_t    gen;
    logic [EpochWidth-1:0] epoch_idx;
    logic                  init;
    logic                  enable;
    logic                  host_override;
    logic                  overrun;
    logic [RateWidth-1:0]  code_rate;
    logic [RateWidth-1:0]  carr_rate;
  } filt_side_t;

  filt_side_t side_in;
  filt_side_t side;
  logic       side_valid;

  always_comb begin : filter_side
    side_in.chan          = sel3_q.chan;
    side_in.lane          = sel3_q.lane;
    side_in.gen           = sel3_q.gen;
    side_in.epoch_idx     = sel3_q.epoch_idx;
    side_in.init          = sel3_q.init;
    side_in.enable        = sel3_q.enable;
    side_in.host_override = sel3_q.host_override;
    side_in.overrun       = sel3_q.overrun;
    side_in.code_rate     = sel3_q.code_rate;
    side_in.carr_rate     = sel3_q.carr_rate;
  end

  acg_loop_delay #(
    .data_t(filt_side_t),
    .Stages(DiscLatency)
  ) u_side_delay (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sel3_valid_q),
    .data_i (side_in),
    .valid_o(side_valid),
    .data_o (side)
  );

  // ---------------------------------------------------------------------------------------------
  // Filter and NCO words
  // ---------------------------------------------------------------------------------------------
  loop_coef_table_t                  coef_table;
  logic                              prof_rd_req;
  chan_t                             prof_rd_addr;
  logic                              aid_rd_req;
  chan_t                             aid_rd_addr;
  logic                              ovr_rd_req;
  chan_t                             ovr_rd_addr;
  logic                              st_rd_req;
  chan_t                             st_rd_addr;
  logic                              st_wr_req;
  chan_t                             st_wr_addr;
  loop_state_t                       st_wr_data;
  logic                              filt_valid;
  chan_t                             filt_chan;
  lane_t                             filt_lane;
  logic                              filt_upd;
  logic             [EpochWidth-1:0] filt_target;
  logic             [ RateWidth-1:0] filt_code_rate;
  logic             [ RateWidth-1:0] filt_carr_rate;

  acg_loop_filt #(
    .Cfg(Cfg)
  ) u_filt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_i       (disc_valid),
    .chan_i        (side.chan),
    .lane_i        (side.lane),
    .epoch_idx_i   (side.epoch_idx),
    .init_i        (side.init),
    .enable_i      (side.enable),
    .override_i    (side.host_override),
    .overrun_i     (side.overrun),
    .code_rate_i   (side.code_rate),
    .carr_rate_i   (side.carr_rate),
    .err_phase_i   (err_phase),
    .err_freq_i    (err_freq),
    .err_code_i    (err_code),
    .coef_table_i  (coef_table),
    .prof_rd_req_o (prof_rd_req),
    .prof_rd_addr_o(prof_rd_addr),
    .prof_rd_data_i(prof_rd_data),
    .aid_rd_req_o  (aid_rd_req),
    .aid_rd_addr_o (aid_rd_addr),
    .aid_rd_data_i (aid_rd_data),
    .ovr_rd_req_o  (ovr_rd_req),
    .ovr_rd_addr_o (ovr_rd_addr),
    .ovr_rd_data_i (ovr_rd_data),
    .st_rd_req_o   (st_rd_req),
    .st_rd_addr_o  (st_rd_addr),
    .st_rd_data_i  (st_rd_data),
    .st_wr_req_o   (st_wr_req),
    .st_wr_addr_o  (st_wr_addr),
    .st_wr_data_o  (st_wr_data),
    .valid_o       (filt_valid),
    .chan_o        (filt_chan),
    .lane_o        (filt_lane),
    .upd_o         (filt_upd),
    .target_o      (filt_target),
    .code_rate_o   (filt_code_rate),
    .carr_rate_o   (filt_carr_rate)
  );

  // ---------------------------------------------------------------------------------------------
  // Parameter and state RAMs: one 1R1W RAM of NC words per group (read at different pipeline
  // cycles). The control parameters are read at t+1, the FLL reference in the discriminators,
  // the profile, aiding and override parameters and the filter state in the filter. A register
  // command uses the ports only while the pipeline is empty, so its requests never meet the
  // pipeline's (asserted below).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumRams = 6;
  localparam int unsigned RamCtrl = 0;
  localparam int unsigned RamProf = 1;
  localparam int unsigned RamAid = 2;
  localparam int unsigned RamOvr = 3;
  localparam int unsigned RamState = 4;
  localparam int unsigned RamRef = 5;
  localparam int unsigned RamWidth[NumRams] = '{
    $bits(loop_ctrl_t),
    $bits(loop_prof_t),
    $bits(loop_aid_t),
    $bits(loop_ovr_t),
    $bits(loop_state_t),
    $bits(loop_ref_t)
  };

  // Position of RAM k's word in the packed port vectors: the widths of RAMs 0 .. k-1.
  function automatic int unsigned ram_lsb(int unsigned ram);
    int unsigned lsb;
    lsb = 0;
    for (int unsigned idx = 0; idx < ram; idx++) begin
      lsb += RamWidth[idx];
    end
    return lsb;
  endfunction

  localparam int unsigned RamBits = ram_lsb(NumRams);

  logic  [NumRams-1:0] ram_rd_req;
  chan_t [NumRams-1:0] ram_rd_addr;
  logic  [RamBits-1:0] ram_rd_data;
  logic  [NumRams-1:0] ram_wr_req;
  chan_t [NumRams-1:0] ram_wr_addr;
  logic  [RamBits-1:0] ram_wr_data;

  always_comb begin : ram_ports
    logic [NumGroups-1:0] cmd_groups;
    cmd_groups                                         = cmd_wr ? cmd_wr_groups : '0;
    ram_rd_req[RamCtrl]                                = iss1_valid_q;
    ram_rd_addr[RamCtrl]                               = iss1_q.chan;
    ram_rd_req[RamProf]                                = prof_rd_req;
    ram_rd_addr[RamProf]                               = prof_rd_addr;
    ram_rd_req[RamAid]                                 = aid_rd_req;
    ram_rd_addr[RamAid]                                = aid_rd_addr;
    ram_rd_req[RamOvr]                                 = ovr_rd_req;
    ram_rd_addr[RamOvr]                                = ovr_rd_addr;
    ram_rd_req[RamState]                               = st_rd_req;
    ram_rd_addr[RamState]                              = st_rd_addr;
    ram_rd_req[RamRef]                                 = ref_rd_req;
    ram_rd_addr[RamRef]                                = ref_rd_addr;
    // The parameter groups are written by WRITE commands only, the state and the reference by
    // the pipeline only.
    ram_wr_req[RamCtrl]                                = cmd_groups[acg_loop_pkg::GroupCtrl];
    ram_wr_req[RamProf]                                = cmd_groups[acg_loop_pkg::GroupProf];
    ram_wr_req[RamAid]                                 = cmd_groups[acg_loop_pkg::GroupAid];
    ram_wr_req[RamOvr]                                 = cmd_groups[acg_loop_pkg::GroupOvr];
    ram_wr_req[RamState]                               = st_wr_req;
    ram_wr_req[RamRef]                                 = ref_wr_req;
    ram_wr_addr                                        = {NumRams{cmd_chan}};
    ram_wr_addr[RamState]                              = st_wr_addr;
    ram_wr_addr[RamRef]                                = ref_wr_addr;
    ram_wr_data                                        = '0;
    ram_wr_data[ram_lsb(RamCtrl)+:RamWidth[RamCtrl]]   = cmd_ctrl;
    ram_wr_data[ram_lsb(RamProf)+:RamWidth[RamProf]]   = cmd_prof;
    ram_wr_data[ram_lsb(RamAid)+:RamWidth[RamAid]]     = cmd_aid;
    ram_wr_data[ram_lsb(RamOvr)+:RamWidth[RamOvr]]     = cmd_ovr;
    ram_wr_data[ram_lsb(RamState)+:RamWidth[RamState]] = st_wr_data;
    ram_wr_data[ram_lsb(RamRef)+:RamWidth[RamRef]]     = ref_wr_data;
  end

  // A WRITE of the control group marks the channel's control parameters as written.
  assign ctrl_set = ram_wr_req[RamCtrl];

  assign ctrl_rd_data = ram_rd_data[ram_lsb(RamCtrl)+:RamWidth[RamCtrl]];
  assign prof_rd_data = ram_rd_data[ram_lsb(RamProf)+:RamWidth[RamProf]];
  assign aid_rd_data = ram_rd_data[ram_lsb(RamAid)+:RamWidth[RamAid]];
  assign ovr_rd_data = ram_rd_data[ram_lsb(RamOvr)+:RamWidth[RamOvr]];
  assign st_rd_data = ram_rd_data[ram_lsb(RamState)+:RamWidth[RamState]];
  assign ref_rd_data = ram_rd_data[ram_lsb(RamRef)+:RamWidth[RamRef]];

  for (genvar ram = 0; ram < NumRams; ram++) begin : gen_ram
    acg_ram_2p #(
      .Words    (NC),
      .DataWidth(RamWidth[ram])
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (ram_rd_req[ram] || cmd_rd),
      .rd_addr_i(cmd_rd ? cmd_chan : ram_rd_addr[ram]),
      .rd_data_o(ram_rd_data[ram_lsb(ram)+:RamWidth[ram]]),
      .wr_req_i (ram_wr_req[ram]),
      .wr_addr_i(ram_wr_addr[ram]),
      .wr_data_i(ram_wr_data[ram_lsb(ram)+:RamWidth[ram]]),
      .wr_mask_i(1'b1)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Retire: interlock release, update push, record fields (errors delayed to the filter end)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    err_t phase;
    err_t freq;
    err_t code;
  } errs_t;

  errs_t              errs_in;
  errs_t              errs_out;
  logic               errs_valid;
  acg_pkg::chan_gen_t filt_gen;  // run generation of the epoch leaving the filter
  logic               gen_valid;
  loop_upd_t          upd_new;
  logic               upd_push;

  assign errs_in.phase = err_phase;
  assign errs_in.freq  = err_freq;
  assign errs_in.code  = err_code;

  acg_loop_delay #(
    .data_t(errs_t),
    .Stages(FiltLatency)
  ) u_errs_delay (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(disc_valid),
    .data_i (errs_in),
    .valid_o(errs_valid),
    .data_o (errs_out)
  );

  // The filter carries the channel and the target; the generation goes alongside it.
  acg_loop_delay #(
    .data_t(acg_pkg::chan_gen_t),
    .Stages(FiltLatency)
  ) u_gen_delay (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(disc_valid),
    .data_i (side.gen),
    .valid_o(gen_valid),
    .data_o (filt_gen)
  );

  always_comb begin : retire
    retire_valid         = filt_valid;
    retire_chan          = filt_chan;
    upd_push             = filt_valid && filt_upd;
    upd_new.chan         = filt_chan;
    upd_new.gen          = filt_gen;
    upd_new.target_epoch = filt_target;
    upd_new.code_rate    = filt_code_rate;
    upd_new.carr_rate    = filt_carr_rate;
    for (int unsigned lane = 0; lane < NL; lane++) begin
      upd_skip[lane] = filt_valid && !filt_upd && (32'(filt_lane) == lane);
    end
  end

  acg_loop_out #(
    .Cfg           (Cfg),
    .epoch_out_t   (epoch_out_t),
    .loop_upd_t    (loop_upd_t),
    .epoch_rec_in_t(epoch_rec_in_t),
    .RecDepth      (RecDepth),
    .UpdDepth      (UpdDepth)
  ) u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(iss1_valid_q),
    .alloc_slot_i (iss1_q.slot),
    .alloc_epoch_i(epoch1_q),
    .field_valid_i(filt_valid),
    .pll_disc_i   (errs_out.phase),
    .fll_disc_i   (errs_out.freq),
    .dll_disc_i   (errs_out.code),
    .upd_push_i   (upd_push),
    .upd_lane_i   (filt_lane),
    .upd_i        (upd_new),
    .upd_valid_o  (upd_valid_o),
    .upd_ready_i  (upd_ready_i),
    .upd_o        (upd_o),
    .upd_pop_o    (upd_pop),
    .rec_valid_o  (rec_valid_o),
    .rec_ready_i  (rec_ready_i),
    .rec_o        (rec_o),
    .rec_release_o(rec_release),
    .idle_o       (out_idle)
  );

  // An issued epoch is counted in flight from its issue to its retirement, when its record
  // entry completes and its update is pushed (the output side is busy from then on).
  assign idle_o = pipe_empty && out_idle && !block;

  for (genvar lane = 0; lane < NL; lane++) begin : gen_upd_stored
    assign upd_stored_o[lane]      = upd_pop[lane];
    assign upd_stored_chan_o[lane] = upd_o[lane].chan;
  end

  // ---------------------------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------------------------
  acg_loop_regs #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .reg_req_valid_i (reg_req_valid_i),
    .reg_req_i       (reg_req_i),
    .reg_rsp_valid_o (reg_rsp_valid_o),
    .reg_rsp_o       (reg_rsp_o),
    .block_o         (block),
    .pipe_empty_i    (pipe_empty),
    .cmd_wr_o        (cmd_wr),
    .cmd_wr_groups_o (cmd_wr_groups),
    .cmd_rd_o        (cmd_rd),
    .cmd_chan_o      (cmd_chan),
    .cmd_ctrl_o      (cmd_ctrl),
    .cmd_prof_o      (cmd_prof),
    .cmd_aid_o       (cmd_aid),
    .cmd_ovr_o       (cmd_ovr),
    .state_clr_o     (state_clr),
    .rd_ctrl_i       (ctrl_rd_data),
    .rd_prof_i       (prof_rd_data),
    .rd_aid_i        (aid_rd_data),
    .rd_ovr_i        (ovr_rd_data),
    .rd_state_i      (st_rd_data),
    .rd_ref_i        (ref_rd_data),
    .rd_state_valid_i(rb_state_valid),
    .epoch_done_i    (retire_valid),
    .upd_done_i      (upd_push),
    .coef_table_o    (coef_table)
  );

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_chan_type, $bits(chan_idx_t) == ChanWidth)
  `ACG_ASSERT_INIT(check_fingers, (NF <= MaxFingers) && (MaxFingers == 8))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(epoch_valid_known, !$isunknown(epoch_valid_i), clk_i, rst_ni)
  `ACG_ASSERT(upd_ready_known, !$isunknown(upd_ready_i), clk_i, rst_ni)
  `ACG_ASSERT(rec_ready_known, !$isunknown(rec_ready_i), clk_i, rst_ni)
  for (genvar lane = 0; lane < NL; lane++) begin : gen_lane_checks
    // The lane holds an offered epoch until it is taken.
    `ACG_ASSUME(epoch_stable,
                epoch_valid_i[lane] && !epoch_ready_o[lane] |=> $stable(epoch_i[lane]), clk_i,
                rst_ni)
    // Lane l offers only its own channels (c mod NL = l: the channel's low bits, NL being 1
    // or 2).
    logic own_chan;
    assign own_chan = (NL == 1) || (32'(epoch_i[lane].chan[LaneWidth-1:0]) == lane);
    `ACG_ASSUME(epoch_lane, epoch_valid_i[lane] |-> own_chan, clk_i, rst_ni)
  end
  // The pipeline paths stay aligned.
  `ACG_ASSERT(side_aligned, side_valid == disc_valid, clk_i, rst_ni)
  `ACG_ASSERT(errs_aligned, errs_valid == filt_valid, clk_i, rst_ni)
  `ACG_ASSERT(gen_aligned, gen_valid == filt_valid, clk_i, rst_ni)
  // Commands use the RAM ports only while the pipeline is idle.
  logic pipe_rd_any;
  assign pipe_rd_any = iss1_valid_q || ref_rd_req || prof_rd_req || aid_rd_req || ovr_rd_req
                    || st_rd_req;
  `ACG_ASSERT(cmd_ports_free, cmd_rd |-> !pipe_rd_any, clk_i, rst_ni)
  `ACG_ASSERT(cmd_write_idle, cmd_wr |-> pipe_empty && !iss1_valid_q, clk_i, rst_ni)
`endif

endmodule
