// Ring register window of the results DMA (0x08000 .. 0x08FFF of doc/registers.rst): decodes
// the access acg_regs forwards, hands writes to the rings and answers with the read value.
//
// Ring r occupies 0x40 bytes from 0x40 * r; word k of a ring is the register ring_reg_e k. The
// read-channel error log occupies 0x100 .. 0x10F (rd_err_reg_e). Offsets beyond the rings or
// their last register outside the log, misaligned addresses, writes with a partial strobe,
// writes to read-only registers, a RING_RD write outside RING_WR - 2^size .. RING_WR while the
// ring runs, and any access while the rings are in reset (rings_run_i low) answer with error
// and change nothing. The window has its own reset (the core reset), so every access is
// answered, also across a reset of the rings.
// RING_RD range check in two stages: RING_WR of the addressed ring minus the written value is
// registered with the request (one 32-bit subtract), and compared with 2^size in the next
// cycle. RING_WR only grows, by at most the host's next release, so the value of the request
// cycle is never above the one a host read before writing.
// Latency: the request is registered; the write reaches its ring or the log in the next cycle,
// and reg_rsp_valid_o pulses one cycle after that with the read value of that cycle (two
// cycles after reg_req_valid_i). Handshakes: one-cycle pulses, one access outstanding.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_dma_regs #(
  parameter type reg_req_t = logic,  // register access
  parameter type reg_rsp_t = logic,  // register answer
  parameter int unsigned NumRings = acg_dma_pkg::NumRings
) (
  input  logic                                      clk_i,            // core clock
  input  logic                                      rst_ni,           // core reset
  input  logic                                      rings_run_i,      // rings out of reset
  // Register window
  input  logic                                      reg_req_valid_i,  // access (pulse)
  input  reg_req_t                                  reg_req_i,
  output logic                                      reg_rsp_valid_o,  // answer (pulse)
  output reg_rsp_t                                  reg_rsp_o,
  // Rings
  output logic                       [NumRings-1:0] ring_wr_valid_o,  // write to ring r
  output acg_dma_pkg::ring_reg_wr_t                 ring_wr_o,        // register and data
  input  acg_dma_pkg::ring_rdata_t   [NumRings-1:0] ring_rdata_i,     // read values
  // Read-channel error log
  output logic                                      rd_err_clear_o,   // W1C of RD_ERR_RESP [8]
  input  acg_dma_pkg::rd_err_rdata_t                rd_err_rdata_i    // its read values
);

  import acg_pkg::*;
  import acg_dma_pkg::*;

  localparam int unsigned WindowBits = 12;  // 4 KiB window
  localparam int unsigned RingFieldBits = WindowBits - RingStrideBits;

  reg_req_t                     req_q;
  logic                         exec_q;
  logic                         aligned;
  logic                         strobe_ok;
  logic     [RingFieldBits-1:0] ring_field;
  logic     [ RingRegWidth-1:0] reg_field;
  logic                         ring_mapped;
  logic                         log_mapped;
  logic                         mapped;
  logic                         read_only;
  logic                         rd_write;
  logic                         ring_running;
  logic     [SizeCodeWidth-1:0] ring_size;
  logic                         rd_range_error;
  logic     [RingFieldBits-1:0] req_ring;
  logic     [             31:0] rd_diff_d;
  logic     [             31:0] rd_diff_q;
  logic     [              1:0] log_field;
  logic                         error;
  reg_rsp_t                     rsp_d;
  logic                         rsp_valid_q;
  reg_rsp_t                     rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Request register and decode
  // ---------------------------------------------------------------------------------------------
  `ACG_FF(exec_q, reg_req_valid_i, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(req_q, reg_req_i, reg_req_valid_i, clk_i)

  // RING_RD range check, first stage: RING_WR of the addressed ring minus the written value.
  always_comb begin : rd_range_subtract
    req_ring  = reg_req_i.addr[RingStrideBits+:RingFieldBits];
    rd_diff_d = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (32'(req_ring) == r) begin
        rd_diff_d = ring_rdata_i[r][RegWr] - reg_req_i.wdata;
      end
    end
  end

  `ACG_FFLNR(rd_diff_q, rd_diff_d, reg_req_valid_i, clk_i)

  always_comb begin : decode
    ring_field = req_q.addr[RingStrideBits+:RingFieldBits];
    reg_field = req_q.addr[2+:RingRegWidth];
    log_field = req_q.addr[2+:2];
    aligned = (req_q.addr[1:0] == 2'b00);
    strobe_ok = !req_q.write || (req_q.wstrb == 4'hF);
    ring_mapped = (32'(ring_field) < NumRings) && (32'(reg_field) < NumRingRegs);
    log_mapped = (req_q.addr[RdErrBlockBits+:WindowBits-RdErrBlockBits] == RdErrBlock);
    mapped = ring_mapped || log_mapped;
    read_only = ring_mapped
              ? (reg_field inside {RegWr, RegErrAddrLo, RegErrAddrHi, RegErrResp, RegDropped})
              : (log_field != RegRdErrResp);
    // RING_RD range check, second stage: while the ring runs, RING_WR - value <= 2^size.
    ring_running = 1'b0;
    ring_size = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (32'(ring_field) == r) begin
        ring_running = ring_rdata_i[r][RegStatus][StatusRunningBit];
        ring_size    = ring_rdata_i[r][RegCtrl][CtrlSizeLsb+:SizeCodeWidth];
      end
    end
    rd_write = req_q.write && ring_mapped && (reg_field == RegRd);
    rd_range_error = rd_write && ring_running && (rd_diff_q > (32'd1 << ring_size));
    error = !aligned || !strobe_ok || !mapped || (req_q.write && read_only) || rd_range_error
          || !rings_run_i;

    ring_wr_o.idx = ring_reg_e'(reg_field);
    ring_wr_o.wdata = req_q.wdata;
    ring_wr_valid_o = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_wr_valid_o[r] = exec_q && req_q.write && !error && ring_mapped && (32'(ring_field) == r);
    end
    rd_err_clear_o = exec_q && req_q.write && !error && log_mapped && req_q.wdata[ErrRespValidBit];
  end

  // ---------------------------------------------------------------------------------------------
  // Response: the read value of the addressed register, or error
  // ---------------------------------------------------------------------------------------------
  always_comb begin : response
    rsp_d       = '0;
    rsp_d.error = error;
    if (!error && !req_q.write && log_mapped) begin
      rsp_d.rdata = rd_err_rdata_i[log_field];
    end else if (!error && !req_q.write) begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (32'(ring_field) == r) begin
          rsp_d.rdata = ring_rdata_i[r][reg_field];
        end
      end
    end
  end

  `ACG_FF(rsp_valid_q, exec_q, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(rsp_q, rsp_d, exec_q, clk_i)

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_req_width, $bits(reg_req_t) == RegAddrWidth + 1 + 32 + 4)
  `ACG_ASSERT_INIT(check_rsp_width, $bits(reg_rsp_t) == 32 + 1)
  `ACG_ASSERT_INIT(check_rings, NumRings <= 2 ** RingFieldBits)
  `ACG_ASSERT_INIT(check_regs,
                   (NumRingRegs <= 2 ** RingRegWidth) && (2 + RingRegWidth == RingStrideBits))

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(req_valid_known, !$isunknown({reg_req_valid_i, rings_run_i}), clk_i, rst_ni)
  // One access at a time: no new request until the answer of the last one.
  `ACG_ASSUME(one_outstanding, reg_req_valid_i |=> !reg_req_valid_i ##1 !reg_req_valid_i, clk_i,
              rst_ni)
  `ACG_ASSERT(ring_write_onehot0, $onehot0({ring_wr_valid_o, rd_err_clear_o}), clk_i, rst_ni)
  // A RING_RD write is taken only within RING_WR - 2^size .. RING_WR while the ring runs,
  // checked against RING_WR of this cycle, which the completion of the request cycle may have
  // moved on by at most two records.
  logic [31:0] chk_wr_now;

  always_comb begin : rd_range_model
    chk_wr_now = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (32'(ring_field) == r) begin
        chk_wr_now = ring_rdata_i[r][RegWr];
      end
    end
  end

  logic chk_rd_in_range;

  assign chk_rd_in_range = (chk_wr_now - req_q.wdata) <= (32'd1 << ring_size) + 32'd2;

  `ACG_ASSERT(rd_write_in_range,
              (|ring_wr_valid_o) && rd_write && ring_running |-> chk_rd_in_range, clk_i, rst_ni)
  `ACG_ASSERT(log_and_ring_apart, !(ring_mapped && log_mapped), clk_i, rst_ni)
  // Every access is answered, two cycles later, whatever the state of the rings.
  `ACG_ASSERT(answer_follows, reg_req_valid_i |=> ##1 reg_rsp_valid_o, clk_i, rst_ni)
  `ACG_ASSERT(answer_only_owed, reg_rsp_valid_o |-> $past(reg_req_valid_i, 2), clk_i, rst_ni)
`endif

endmodule
