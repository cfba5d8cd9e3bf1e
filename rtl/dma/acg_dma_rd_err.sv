// Read-channel error log of the results DMA (core clock): RD_ERR_ADDR, RD_ERR_RESP and
// RD_ERR_COUNT of doc/registers.rst, from the read-burst error reports of the bus side.
//
// A report (a read burst that returned SLVERR or DECERR) increments RD_ERR_COUNT (saturating),
// pulses evt_error_o one cycle later, and is logged (address, response, valid bit) when no
// report is logged yet (RD_ERR_RESP bit 8 clear); a write of RD_ERR_RESP with bit 8 set clears
// the valid bit (W1C; a report in the same cycle is logged and keeps it set).
// Latency: the log and the count follow the report by one cycle, the event too.
// Handshakes: err_valid_i a one-cycle pulse (the crossing is never back-pressured here);
// clear_i a one-cycle pulse; evt_error_o a one-cycle pulse.
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_dma_rd_err (
  input  logic                       clk_i,        // core clock
  input  logic                       rst_ni,       // core reset of the rings
  // Read-burst error reports (from the bus side)
  input  logic                       err_valid_i,  // a failing read burst (pulse)
  input  acg_dma_pkg::rd_err_t       err_i,        // its address and response
  // Register window
  input  logic                       clear_i,      // RD_ERR_RESP written with bit 8 set
  output acg_dma_pkg::rd_err_rdata_t rdata_o,      // read values of the four registers
  // Event
  output logic                       evt_error_o   // a read burst failed (pulse)
);

  import acg_pkg::*;
  import acg_dma_pkg::*;

  logic             log_load;
  logic             valid_d;
  logic             valid_q;
  axi_addr_t        addr_q;
  logic      [ 1:0] resp_q;
  logic      [31:0] count_d;
  logic      [31:0] count_q;

  always_comb begin : error_log
    log_load = err_valid_i && !valid_q;
    valid_d  = valid_q;
    if (clear_i) begin
      valid_d = 1'b0;
    end
    if (log_load) begin
      valid_d = 1'b1;
    end
    count_d = count_q;
    if (err_valid_i && (count_q != '1)) begin
      count_d = count_q + 1'b1;
    end
  end

  `ACG_FF(valid_q, valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(addr_q, err_i.addr, log_load, '0, clk_i, rst_ni)
  `ACG_FFL(resp_q, err_i.resp, log_load, '0, clk_i, rst_ni)
  `ACG_FF(count_q, count_d, '0, clk_i, rst_ni)
  `ACG_FF(evt_error_o, err_valid_i, 1'b0, clk_i, rst_ni)

  always_comb begin : read_values
    rdata_o                                    = '0;
    rdata_o[RegRdErrAddrLo]                    = addr_q[31:0];
    rdata_o[RegRdErrAddrHi][AxiAddrWidth-33:0] = addr_q[AxiAddrWidth-1:32];
    rdata_o[RegRdErrResp][1:0]                 = resp_q;
    rdata_o[RegRdErrResp][ErrRespValidBit]     = valid_q;
    rdata_o[RegRdErrCount]                     = count_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({err_valid_i, clear_i}), clk_i, rst_ni)
  `ACG_ASSERT(report_is_error, err_valid_i |-> (err_i.resp != AxiRespOkay), clk_i, rst_ni)
  // The log holds the first report since its clear; the count never wraps.
  `ACG_ASSERT(log_kept, valid_q && !clear_i |=> valid_q && $stable({addr_q, resp_q}), clk_i, rst_ni)
  `ACG_ASSERT(count_saturates, (count_q == '1) |=> (count_q == '1), clk_i, rst_ni)
`endif

endmodule
