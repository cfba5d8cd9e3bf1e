// Scheduler stand-in of the acquisition harness, one per lane: takes the unit's handover
// commands and answers them by rules the test sets, as acg_sched's command port would.
//
// Function: ready_o rises ready_delay_i cycles after a command is offered; answer_delay_i cycles
// after the handshake the command is checked and answered with one pulse: refused_o when the
// operation is not ChanCmdHandover, the channel is not one of this lane's, its state is not
// ChanIdle, ChanOverrun or ChanCfgError, its handover pool bit (pool_i, as the unit drives it in
// the checking cycle) is clear, or refuse_i has its bit set; otherwise done_o, and the channel
// goes to ChanCfgError when cfg_error_i has its bit set (a START that finds the configuration
// illegal) or to ChanStarting. A started channel gets its first slot grant (grant_first_o with
// grant_chan_o) grant_delay_i cycles later and goes to ChanRunning. One command at a time:
// ready_o stays low until the command is answered and its grant sent.
// State changes leave on st_wr_*_o for the harness's channel-state array, in the cycle before
// the done or grant pulse, so that the unit sees the new state with the pulse. Every answer and
// grant is a line of acq_ho_l<Lane>.log: "A <accept cycle> <answer cycle> <result> <command>"
// (result 0 done, 1 refused, 2 done with ChanCfgError, 3 refused for a channel of another
// lane) and "G <cycle> <channel>". Simulation only.
module acg_tb_acq_sched_stub
  import acg_pkg::*;
#(
  parameter  type         host_cmd_t  = logic,
  parameter  int unsigned NumChannels = 8,
  parameter  int unsigned NumLanes    = 1,
  parameter  int unsigned Lane        = 0,
  localparam int unsigned ChanWidth   = $clog2(NumChannels)
) (
  input  logic                          clk_i,           // core clock
  input  logic                          rst_ni,          // asynchronous, active low
  input  logic        [           31:0] cycle_i,         // harness cycle count
  // Command port
  input  logic                          cmd_valid_i,
  output logic                          cmd_ready_o,
  input  host_cmd_t                     cmd_i,
  output logic                          done_o,          // pulse: executed
  output logic                          refused_o,       // pulse: refused
  output logic                          grant_first_o,   // pulse: first slot grant
  output logic        [  ChanWidth-1:0] grant_chan_o,
  // Rules (test) and channel state (harness)
  input  logic        [           15:0] ready_delay_i,
  input  logic        [           15:0] answer_delay_i,
  input  logic        [           15:0] grant_delay_i,
  input  logic        [NumChannels-1:0] refuse_i,
  input  logic        [NumChannels-1:0] cfg_error_i,
  input  logic        [NumChannels-1:0] pool_i,          // pool bits of the unit
  input  chan_state_e [NumChannels-1:0] state_i,
  output logic                          st_wr_o,         // channel state update
  output logic        [  ChanWidth-1:0] st_wr_chan_o,    // (taken at the edge that
  output chan_state_e                   st_wr_state_o    // raises done or grant)
);

  typedef enum logic [1:0] {
    StubIdle   = 2'd0,  // waiting for a command
    StubAnswer = 2'd1,  // command taken, answer pending
    StubGrant  = 2'd2   // channel started, first grant pending
  } stub_state_e;

  localparam int unsigned ResDone = 0;
  localparam int unsigned ResRefused = 1;
  localparam int unsigned ResCfgError = 2;
  localparam int unsigned ResOtherLane = 3;

  stub_state_e                 st_q;
  logic        [         15:0] wait_q;
  host_cmd_t                   cmd_q;
  logic        [         31:0] accept_cycle_q;
  logic        [ChanWidth-1:0] chan;
  logic                        own_lane;
  logic                        state_ok;
  logic                        refuse;
  logic                        handshake;
  logic                        answer_now;
  logic                        grant_now;
  int                          fd;

  initial begin : open_log
    fd = $fopen($sformatf("acq_ho_l%0d.log", Lane), "w");
  end

  always_comb begin : check_command
    chan = cmd_q.chan;
    own_lane = (int'(chan) % NumLanes) == Lane;
    state_ok  = (state_i[chan] == ChanIdle) || (state_i[chan] == ChanOverrun)
                || (state_i[chan] == ChanCfgError);
    refuse    = (cmd_q.op != ChanCmdHandover) || !own_lane || !state_ok || !pool_i[chan]
                || refuse_i[chan];
    cmd_ready_o = (st_q == StubIdle) && cmd_valid_i && (wait_q >= ready_delay_i);
    handshake = cmd_valid_i && cmd_ready_o;
    answer_now = (st_q == StubAnswer) && (wait_q >= answer_delay_i);
    grant_now = (st_q == StubGrant) && (wait_q >= grant_delay_i);
  end

  // The channel's new state is written at the edge that raises done_o or grant_first_o, so
  // that the unit sees it with the pulse, as from the scheduler's registers.
  always_comb begin : state_write
    st_wr_o       = (answer_now && !refuse) || grant_now;
    st_wr_chan_o  = chan;
    st_wr_state_o = grant_now ? ChanRunning : (cfg_error_i[chan] ? ChanCfgError : ChanStarting);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : stub_fsm
    if (!rst_ni) begin
      st_q           <= StubIdle;
      wait_q         <= '0;
      done_o         <= 1'b0;
      refused_o      <= 1'b0;
      grant_first_o  <= 1'b0;
      grant_chan_o   <= '0;
      accept_cycle_q <= '0;
    end else begin
      done_o        <= 1'b0;
      refused_o     <= 1'b0;
      grant_first_o <= 1'b0;
      unique case (st_q)
        StubIdle: begin
          if (handshake) begin
            st_q           <= StubAnswer;
            wait_q         <= '0;
            cmd_q          <= cmd_i;
            accept_cycle_q <= cycle_i;
          end else begin
            wait_q <= cmd_valid_i ? wait_q + 16'd1 : '0;
          end
        end
        StubAnswer: begin
          if (answer_now) begin
            wait_q <= '0;
            if (refuse) begin
              refused_o <= 1'b1;
              st_q      <= StubIdle;
              $fdisplay(fd, "A %0d %0d %0d %h", accept_cycle_q, cycle_i,
                        own_lane ? ResRefused : ResOtherLane, cmd_q);
            end else begin
              done_o <= 1'b1;
              if (cfg_error_i[chan]) begin
                st_q <= StubIdle;
                $fdisplay(fd, "A %0d %0d %0d %h", accept_cycle_q, cycle_i, ResCfgError, cmd_q);
              end else begin
                st_q <= StubGrant;
                $fdisplay(fd, "A %0d %0d %0d %h", accept_cycle_q, cycle_i, ResDone, cmd_q);
              end
            end
            $fflush(fd);
          end else begin
            wait_q <= wait_q + 16'd1;
          end
        end
        StubGrant: begin
          if (grant_now) begin
            wait_q        <= '0;
            grant_first_o <= 1'b1;
            grant_chan_o  <= chan;
            st_q          <= StubIdle;
            $fdisplay(fd, "G %0d %0d", cycle_i, chan);
            $fflush(fd);
          end else begin
            wait_q <= wait_q + 16'd1;
          end
        end
        default: st_q <= StubIdle;
      endcase
    end
  end

endmodule
