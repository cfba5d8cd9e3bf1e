// Acquisition code load and code RAM: the two code-RAM buffers of acq_code_chips chips (64-bit
// words), the load of a job's G codes into one of them and the replica's read port on the other.
//
// Function: a load writes code g at chip g K / G of buffer load_buf_i, chip k in bit k mod 64
// of word k / 64. LFSR codes are generated with the dual-LFSR Gold rule, eight chips per cycle,
// register A reloading its initial state every a_short chips (several times in one cycle for a
// short a_short); memory codes are read through the DMA read client, one request of
// ceil(code_len / 128) beats per code, all requests issued in code order before their beats
// return; beat b fills words 2 b and 2 b + 1. Both engines run together and share the write
// port, the LFSR word first. A beat with SLVERR or DECERR is not written; the first one gives
// load_error_o with the request address and response, the remaining requests are not issued and
// the beats of those issued are drained.
// Latency: load_done_o (pulse) the cycle after the last word is written and the last beat has
// arrived; an LFSR code of n chips takes about n / 8 cycles; a memory code one cycle per 64 chips
// after its first beat.
// Handshakes: load valid/ready (ready while idle); DMA request and response valid/ready. The
// code read port has no handshake: a read returns the word one cycle later; it must not address
// the buffer being loaded in a cycle that writes it (asserted).
`include "acg/registers.svh"
`include "acg/assertions.svh"

module acg_acq_codeload #(
  parameter acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault,
  parameter type dma_rd_req_t = logic,
  parameter type dma_rd_rsp_t = logic,
  localparam int unsigned CodeAW = $clog2(Cfg.acq_code_chips / 64)
) (
  input logic clk_i,  // core clock
  input logic rst_ni,  // asynchronous reset, active low
  // Load
  input logic load_valid_i,  // load the codes of a job
  output logic load_ready_o,  // idle
  input acg_acq_pkg::code_desc_t [acg_acq_pkg::CodeDescMax-1:0] load_codes_i,  // descriptions
  input logic [1:0] load_groups_i,  // log2 G
  input logic load_buf_i,  // buffer to write
  output logic load_done_o,  // the load has ended (pulse)
  output logic load_error_o,  // with load_done_o: a memory-code read failed
  output logic [acg_pkg::AxiAddrWidth-1:0] load_err_addr_o,  // its request address
  output logic [1:0] load_err_resp_o,  // its response code
  // DMA read client
  output logic dma_rd_req_valid_o,  // a memory-code read
  input logic dma_rd_req_ready_i,  // taken
  output dma_rd_req_t dma_rd_req_o,  // address and beats
  input logic dma_rd_rsp_valid_i,  // a beat
  output logic dma_rd_rsp_ready_o,  // taken
  input dma_rd_rsp_t dma_rd_rsp_i,  // data, response, last
  // Code read port (replica)
  input logic code_rd_req_i,  // read a word
  input logic code_rd_buf_i,  // buffer
  input logic [CodeAW-1:0] code_rd_addr_i,  // word address
  output logic [63:0] code_rd_data_o  // the word, one cycle after the request
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned K = Cfg.acq_code_chips;
  localparam int unsigned GM = Cfg.gc_codes_max;
  localparam int unsigned NG = CodeDescMax;
  localparam int unsigned GW = $clog2(NG);
  localparam int unsigned Words = K / 64;
  localparam int unsigned ChipW = CodeChipWidth + 1;  // chip counter, up to K
  localparam int unsigned BeatW = 8;  // beats of a memory code: <= K / 128
  localparam int unsigned MultW = 4;  // multiples of a_short below 16

  typedef logic [CodeAW-1:0] word_t;
  typedef logic [ChipW-1:0] chip_t;
  typedef acg_codegen_pkg::lfsr_t lfsr_t;

  // What the load keeps of a code description: its LFSR fields as given (the memory-code
  // address overlays them, as in the descriptor).
  typedef struct packed {
    code_src_e                code_src;
    logic [CodeChipWidth-1:0] code_len;
    logic [3:0]               a_len;
    lfsr_t                    a_taps;
    lfsr_t                    a_init;
    logic [CodeChipWidth-1:0] a_short;
    logic [3:0]               b_len;
    lfsr_t                    b_taps;
    lfsr_t                    b_init;
  } code_t;

  // Stages 1 .. len of a register.
  function automatic lfsr_t len_mask(logic [3:0] len);
    lfsr_t mask;
    for (int unsigned k = 0; k < LfsrMaxStages; k++) begin
      mask[k] = k < 32'(len);
    end
    return mask;
  endfunction

  // The memory-code address as the descriptor overlays it on the LFSR fields.
  function automatic logic [AxiAddrWidth-1:0] mcode_addr(
    logic [CodeChipWidth-1:0] a_short, logic [3:0] b_len, lfsr_t b_taps, lfsr_t b_init);
    code_desc_t d;
    d         = '0;
    d.a_short = a_short;
    d.b_len   = b_len;
    d.b_taps  = b_taps;
    d.b_init  = b_init;
    return code_mcode_addr(d);
  endfunction

  logic busy_q;
  logic busy_d;
  logic start;
  code_t [NG-1:0] code_d;
  code_t [NG-1:0] code_q;
  logic [1:0] groups_q;
  logic buf_q;
  logic [GW:0] ncodes;  // G
  word_t [NG-1:0] base;
  // LFSR engine
  logic lf_active_d;
  logic lf_active_q;
  logic [GW:0] lf_g_d;
  logic [GW:0] lf_g_q;
  chip_t lf_chip_d;
  chip_t lf_chip_q;
  lfsr_t lf_a_d;
  lfsr_t lf_a_q;
  lfsr_t lf_b_d;
  lfsr_t lf_b_q;
  logic [CodeChipWidth-1:0] lf_rl_d;
  logic [CodeChipWidth-1:0] lf_rl_q;  // chips from the current one to the next A reload
  logic [7:0] lf_chips;
  logic [63:0] lf_word_d;
  logic [63:0] lf_word_q;
  logic lf_wr_d;
  logic lf_wr_q;  // lf_word_q is complete: written in this cycle
  word_t lf_addr_d;
  word_t lf_addr_q;
  logic lf_gen;
  logic [GW-1:0] lf_idx;
  lfsr_t lf_mask_a;
  lfsr_t lf_mask_b;
  lfsr_t lf_nx_a;  // initial states of the code that starts next
  lfsr_t lf_nx_b;
  logic [CodeChipWidth-1:0] lf_nx_short;
  lfsr_t lf_a_nx;
  lfsr_t lf_b_nx;
  logic [CodeChipWidth-1:0] lf_rl_nx;
  logic [CodeChipWidth-1:0] lf_as_nx;
  logic [8:1] lf_rlm_nx;
  logic [8:1] lf_rlm_q;  // reload offsets of this cycle
  logic [NG-1:0][BeatBits-1:0] unused_desc;
  // Memory engine
  logic [GW:0] mq_g_d;
  logic [GW:0] mq_g_q;  // next code to request
  logic mq_valid_d;
  logic mq_valid_q;
  dma_rd_req_t mq_req_d;
  dma_rd_req_t mq_req_q;
  logic [GW:0] ms_g_d;
  logic [GW:0] ms_g_q;  // code of the oldest outstanding request
  logic [BeatW-1:0] ms_beat_d;
  logic [BeatW-1:0] ms_beat_q;
  logic [GW:0] out_d;
  logic [GW:0] out_q;  // requests issued and not completed
  logic bb_valid_d;
  logic bb_valid_q;
  logic bb_half_d;
  logic bb_half_q;
  logic [127:0] bb_data_q;
  word_t bb_addr_d;
  word_t bb_addr_q;
  logic rsp_take;
  logic rsp_err;
  logic mem_wr;
  logic err_d;
  logic err_q;
  logic [AxiAddrWidth-1:0] err_addr_d;
  logic [1:0] err_resp_d;
  // Write port
  logic wr_en;
  word_t wr_addr;
  logic [63:0] wr_data;
  logic [1:0] ram_req;
  logic [1:0][63:0] ram_rdata;
  logic rd_buf_q;
  logic finish;

  // -------------------------------------------------------------------------------------------
  // Load acceptance: keep the code descriptions
  // -------------------------------------------------------------------------------------------
  always_comb begin : load_accept
    load_ready_o = !busy_q;
    start        = load_valid_i && load_ready_o;
    for (int unsigned g = 0; g < NG; g++) begin
      code_d[g].code_src = load_codes_i[g].code_src;
      code_d[g].code_len = load_codes_i[g].code_len;
      code_d[g].a_len    = load_codes_i[g].a_len;
      code_d[g].a_taps   = load_codes_i[g].a_taps;
      code_d[g].a_init   = load_codes_i[g].a_init;
      code_d[g].a_short  = load_codes_i[g].a_short;
      code_d[g].b_len    = load_codes_i[g].b_len;
      code_d[g].b_taps   = load_codes_i[g].b_taps;
      code_d[g].b_init   = load_codes_i[g].b_init;
      // Handover fields and reserved bits are the control's.
      unused_desc[g] = BeatBits'(load_codes_i[g]);
    end
    ncodes = (GW + 1)'(1) << groups_q;
    for (int unsigned g = 0; g < NG; g++) begin
      base[g] = word_t'(g) << (CodeAW - 32'(groups_q));
    end
  end

  `ACG_FFLNR(code_q, code_d, start, clk_i)
  `ACG_FFLNR(groups_q, load_groups_i, start, clk_i)
  `ACG_FFLNR(buf_q, load_buf_i, start, clk_i)

  // -------------------------------------------------------------------------------------------
  // LFSR engine: the LFSR codes in order, eight chips per cycle into the word register
  // -------------------------------------------------------------------------------------------
  // Chip c uses A_c and B_c: A_0 = B_0 = init, B_c = step(B_c-1), and A_c = init when a_short
  // divides c (a_short != 0), else step(A_c-1). lf_rl_q = chips from lf_chip_q to the next
  // reload, so the reloads of this cycle are at offsets j = lf_rl_q + n a_short <= 8.
  assign lf_idx = lf_g_q[GW-1:0];

  // The reloads of a cycle come from a register (lf_rlm_q, computed a cycle ahead), so that the
  // eight unrolled steps wait for no comparison.
  function automatic logic [8:1] reload_mask(logic [CodeChipWidth-1:0] to_reload,
                                             logic [CodeChipWidth-1:0] a_short);
    logic [8:1] mask;
    mask = '0;
    for (int unsigned j = 1; j <= 8; j++) begin
      for (int unsigned n = 0; n < 8; n++) begin
        if ((a_short != '0) && ((32'(to_reload) + n * 32'(a_short)) == j)) begin
          mask[j] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  always_comb begin : lfsr_chips
    lfsr_t a;
    lfsr_t b;
    logic [MultW-1:0] last_rl;
    lf_mask_a = len_mask(code_q[lf_idx].a_len);
    lf_mask_b = len_mask(code_q[lf_idx].b_len);
    last_rl   = '0;
    for (int unsigned j = 1; j <= 8; j++) begin
      if (lf_rlm_q[j]) begin
        last_rl = MultW'(j);
      end
    end
    a = lf_a_q;
    b = lf_b_q;
    for (int unsigned j = 0; j < 8; j++) begin
      lf_chips[j] = acg_codegen_pkg::lfsr_out(a, lf_mask_a & ~(lf_mask_a >> 1)) ^
        acg_codegen_pkg::lfsr_out(b, lf_mask_b & ~(lf_mask_b >> 1));
      a = lf_rlm_q[j+1] ? (code_q[lf_idx].a_init & lf_mask_a) :
        acg_codegen_pkg::lfsr_step(a, code_q[lf_idx].a_taps & lf_mask_a, lf_mask_a);
      b = acg_codegen_pkg::lfsr_step(b, code_q[lf_idx].b_taps & lf_mask_b, lf_mask_b);
    end
    lf_a_d = a;
    lf_b_d = b;
    if (lf_rlm_q == '0) begin
      lf_rl_d = lf_rl_q - CodeChipWidth'(8);
    end else begin
      lf_rl_d = code_q[lf_idx].a_short - CodeChipWidth'(8 - 32'(last_rl));
    end
  end

  always_comb begin : lfsr_engine
    logic code_end;
    logic [GW:0] g_next;
    lf_active_d = lf_active_q;
    lf_g_d      = lf_g_q;
    lf_chip_d   = lf_chip_q;
    lf_word_d   = lf_word_q;
    lf_addr_d   = lf_addr_q;
    lf_wr_d     = 1'b0;
    // The word register is free again in the cycle its word is written (the write port takes
    // the LFSR word first), so generation never waits.
    lf_gen      = lf_active_q && (code_q[lf_idx].code_src == CodeSrcLfsr);
    code_end    = (lf_chip_q + chip_t'(8)) >= chip_t'(code_q[lf_idx].code_len);
    g_next      = lf_g_q + (GW + 1)'(1);
    if (lf_active_q && !lf_gen) begin
      // A memory code: the memory engine writes it.
      lf_g_d      = g_next;
      lf_active_d = g_next != ncodes;
    end
    if (lf_gen) begin
      lf_word_d[8*lf_chip_q[5:3]+:8] = lf_chips;
      lf_chip_d = lf_chip_q + chip_t'(8);
      if ((lf_chip_q[5:3] == 3'd7) || code_end) begin
        lf_wr_d   = 1'b1;
        lf_addr_d = base[lf_g_q[GW-1:0]] + word_t'(lf_chip_q >> 6);
      end
      if (code_end) begin
        lf_g_d      = g_next;
        lf_chip_d   = '0;
        lf_active_d = g_next != ncodes;
      end
    end
    if (start) begin
      lf_active_d = 1'b1;
      lf_g_d      = '0;
      lf_chip_d   = '0;
    end
  end

  // A code starts from the initial states: they are loaded when its first chip is next (at the
  // load start, after the previous code, after a memory code skipped).
  always_comb begin : lfsr_next
    if (start) begin
      lf_nx_a     = code_d[0].a_init & len_mask(code_d[0].a_len);
      lf_nx_b     = code_d[0].b_init & len_mask(code_d[0].b_len);
      lf_nx_short = code_d[0].a_short;
    end else begin
      lf_nx_a     = code_q[lf_g_d[GW-1:0]].a_init & len_mask(code_q[lf_g_d[GW-1:0]].a_len);
      lf_nx_b     = code_q[lf_g_d[GW-1:0]].b_init & len_mask(code_q[lf_g_d[GW-1:0]].b_len);
      lf_nx_short = code_q[lf_g_d[GW-1:0]].a_short;
    end
    lf_a_nx  = lf_a_d;
    lf_b_nx  = lf_b_d;
    lf_rl_nx = lf_rl_d;
    lf_as_nx = code_q[lf_idx].a_short;
    if (start || (lf_chip_d == '0)) begin
      lf_a_nx  = lf_nx_a;
      lf_b_nx  = lf_nx_b;
      lf_rl_nx = lf_nx_short;
      lf_as_nx = lf_nx_short;
    end
    lf_rlm_nx = reload_mask(lf_rl_nx, lf_as_nx);
  end

  `ACG_FF(lf_active_q, lf_active_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(lf_g_q, lf_g_d, '0, clk_i, rst_ni)
  `ACG_FF(lf_chip_q, lf_chip_d, '0, clk_i, rst_ni)
  `ACG_FF(lf_wr_q, lf_wr_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(lf_word_q, lf_word_d, lf_gen, clk_i)
  `ACG_FFLNR(lf_addr_q, lf_addr_d, lf_gen, clk_i)
  `ACG_FFLNR(lf_a_q, lf_a_nx, start || lf_active_q, clk_i)
  `ACG_FFLNR(lf_b_q, lf_b_nx, start || lf_active_q, clk_i)
  `ACG_FFLNR(lf_rl_q, lf_rl_nx, start || lf_active_q, clk_i)
  `ACG_FFLNR(lf_rlm_q, lf_rlm_nx, start || lf_active_q, clk_i)

  // -------------------------------------------------------------------------------------------
  // Memory engine, requests: every memory code in order, until an error
  // -------------------------------------------------------------------------------------------
  always_comb begin : mem_requests
    mq_g_d     = mq_g_q;
    mq_valid_d = mq_valid_q;
    mq_req_d   = mq_req_q;
    if (mq_valid_q && dma_rd_req_ready_i) begin
      mq_valid_d = 1'b0;
    end
    if (busy_q && !mq_valid_d && (mq_g_q != ncodes) && !err_q) begin
      mq_g_d = mq_g_q + (GW + 1)'(1);
      if (code_q[mq_g_q[GW-1:0]].code_src == CodeSrcMemory) begin
        mq_valid_d = 1'b1;
        mq_req_d = '0;
        mq_req_d.addr = mcode_addr(
          code_q[mq_g_q[GW-1:0]].a_short,
          code_q[mq_g_q[GW-1:0]].b_len,
          code_q[mq_g_q[GW-1:0]].b_taps,
          code_q[mq_g_q[GW-1:0]].b_init
        );
        mq_req_d.beats = BeatW'((32'(code_q[mq_g_q[GW-1:0]].code_len) + 127) >> 7);
      end
    end
    if (start) begin
      mq_g_d     = '0;
      mq_valid_d = 1'b0;
    end
  end

  `ACG_FF(mq_g_q, mq_g_d, '0, clk_i, rst_ni)
  `ACG_FF(mq_valid_q, mq_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(mq_req_q, mq_req_d, !mq_valid_q || dma_rd_req_ready_i, clk_i)

  assign dma_rd_req_valid_o = mq_valid_q;
  assign dma_rd_req_o       = mq_req_q;

  // -------------------------------------------------------------------------------------------
  // Memory engine, beats: one beat buffer, written as two words
  // -------------------------------------------------------------------------------------------
  always_comb begin : mem_beats
    logic [GW:0] g_next;
    mem_wr             = bb_valid_q && !lf_wr_q;
    dma_rd_rsp_ready_o = !bb_valid_q || (mem_wr && bb_half_q);
    rsp_take           = dma_rd_rsp_valid_i && dma_rd_rsp_ready_o;
    rsp_err            = rsp_take && dma_rd_rsp_i.resp[1];
    // The code of the oldest outstanding request: the next memory code from ms_g_q on.
    g_next             = ms_g_q;
    for (int unsigned g = NG; g > 0; g--) begin
      if (((g - 1) >= 32'(ms_g_q)) && (code_q[g-1].code_src == CodeSrcMemory)) begin
        g_next = (GW + 1)'(g - 1);
      end
    end
    ms_g_d     = ms_g_q;
    ms_beat_d  = ms_beat_q;
    bb_valid_d = bb_valid_q;
    bb_half_d  = bb_half_q;
    bb_addr_d  = bb_addr_q;
    if (mem_wr) begin
      bb_half_d = !bb_half_q;
      bb_addr_d = bb_addr_q + word_t'(1);
      if (bb_half_q) begin
        bb_valid_d = 1'b0;
      end
    end
    if (rsp_take) begin
      bb_valid_d = !rsp_err;
      bb_half_d  = 1'b0;
      bb_addr_d  = base[g_next[GW-1:0]] + word_t'({ms_beat_q, 1'b0});
      ms_beat_d  = ms_beat_q + BeatW'(1);
      ms_g_d     = g_next;
      if (dma_rd_rsp_i.last) begin
        ms_beat_d = '0;
        ms_g_d    = g_next + (GW + 1)'(1);
      end
    end
    if (start) begin
      ms_g_d    = '0;
      ms_beat_d = '0;
    end
    out_d = out_q + (GW + 1)'(mq_valid_q && dma_rd_req_ready_i)
          - (GW + 1)'(rsp_take && dma_rd_rsp_i.last);
    err_d = err_q;
    err_addr_d = load_err_addr_o;
    err_resp_d = load_err_resp_o;
    if (rsp_err && !err_q) begin
      err_d = 1'b1;
      err_addr_d = mcode_addr(
        code_q[g_next[GW-1:0]].a_short,
        code_q[g_next[GW-1:0]].b_len,
        code_q[g_next[GW-1:0]].b_taps,
        code_q[g_next[GW-1:0]].b_init
      );
      err_resp_d = dma_rd_rsp_i.resp;
    end
    if (start) begin
      err_d = 1'b0;
    end
  end

  `ACG_FF(ms_g_q, ms_g_d, '0, clk_i, rst_ni)
  `ACG_FF(ms_beat_q, ms_beat_d, '0, clk_i, rst_ni)
  `ACG_FF(out_q, out_d, '0, clk_i, rst_ni)
  `ACG_FF(bb_valid_q, bb_valid_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(bb_half_q, bb_half_d, 1'b0, clk_i, rst_ni)
  `ACG_FFLNR(bb_addr_q, bb_addr_d, rsp_take || mem_wr, clk_i)
  `ACG_FFLNR(bb_data_q, dma_rd_rsp_i.data, rsp_take, clk_i)
  `ACG_FF(err_q, err_d, 1'b0, clk_i, rst_ni)
  `ACG_FFL(load_err_addr_o, err_addr_d, rsp_err && !err_q, '0, clk_i, rst_ni)
  `ACG_FFL(load_err_resp_o, err_resp_d, rsp_err && !err_q, '0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Load end
  // -------------------------------------------------------------------------------------------
  always_comb begin : load_end
    finish = busy_q && !start && !lf_active_q && !lf_wr_q && !mq_valid_q
          && ((mq_g_q == ncodes) || err_q) && (out_q == '0) && !bb_valid_q;
    busy_d = (busy_q && !finish) || start;
  end

  `ACG_FF(busy_q, busy_d, 1'b0, clk_i, rst_ni)
  `ACG_FF(load_done_o, finish, 1'b0, clk_i, rst_ni)
  `ACG_FFL(load_error_o, err_q, finish, 1'b0, clk_i, rst_ni)

  // -------------------------------------------------------------------------------------------
  // Code RAM: each buffer is written by the load or read by the replica
  // -------------------------------------------------------------------------------------------
  always_comb begin : write_port
    wr_en   = lf_wr_q || mem_wr;
    wr_addr = lf_wr_q ? lf_addr_q : bb_addr_q;
    wr_data = lf_wr_q ? lf_word_q : (bb_half_q ? bb_data_q[127:64] : bb_data_q[63:0]);
    for (int unsigned b = 0; b < 2; b++) begin
      ram_req[b] = (wr_en && (buf_q == 1'(b))) || (code_rd_req_i && (code_rd_buf_i == 1'(b)));
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_buf
    logic we;
    assign we = wr_en && (buf_q == 1'(b));

    acg_ram_1p #(
      .Words    (Words),
      .DataWidth(64),
      .MaskWidth(1)
    ) i_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req[b]),
      .we_i   (we),
      .addr_i (we ? wr_addr : code_rd_addr_i),
      .wdata_i(wr_data),
      .wmask_i(1'b1),
      .rdata_o(ram_rdata[b])
    );
  end

  `ACG_FFLNR(rd_buf_q, code_rd_buf_i, code_rd_req_i, clk_i)

  assign code_rd_data_o = ram_rdata[rd_buf_q];

  // -------------------------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------------------------
  `ACG_ASSERT_INIT(check_cfg, acg_pkg::acg_cfg_check(Cfg))
  `ACG_ASSERT_INIT(check_words, (Words == (1 << CodeAW)) && (K / GM >= 256))
  `ACG_ASSERT_INIT(check_beats, K / 128 < (1 << BeatW))
  `ACG_ASSERT_INIT(check_req_type, $bits(dma_rd_req_t) == AxiAddrWidth + 8)

  // -------------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------------
`ifdef ACG_ASSERTIONS_ENABLED
  `ACG_ASSERT(inputs_known, !$isunknown({load_valid_i, dma_rd_req_ready_i, dma_rd_rsp_valid_i,
                                         code_rd_req_i}), clk_i, rst_ni)
  `ACG_ASSERT(req_valid_held, dma_rd_req_valid_o && !dma_rd_req_ready_i |=> dma_rd_req_valid_o,
              clk_i, rst_ni)
  `ACG_ASSERT(req_stable, dma_rd_req_valid_o && !dma_rd_req_ready_i |=> $stable(dma_rd_req_o),
              clk_i, rst_ni)
  `ACG_ASSERT(req_aligned,
              dma_rd_req_valid_o |-> (dma_rd_req_o.addr[3:0] == '0) && (dma_rd_req_o.beats != '0),
              clk_i, rst_ni)
  `ACG_ASSERT(groups_legal, busy_q |-> (32'(groups_q) <= $clog2(GM)), clk_i, rst_ni)
  `ACG_ASSERT(beats_expected, dma_rd_rsp_valid_i |-> (out_q != '0), clk_i, rst_ni)
  `ACG_ASSERT(outstanding_in_bounds, 32'(out_q) <= NG, clk_i, rst_ni)
  // A load never writes the buffer the replica reads in the same cycle.
  `ACG_ASSERT(no_buffer_conflict, !(wr_en && code_rd_req_i && (code_rd_buf_i == buf_q)), clk_i,
              rst_ni)
  `ACG_ASSERT(lfsr_len_legal, lf_gen |-> (lf_mask_a[1] && lf_mask_b[1]), clk_i, rst_ni)
  `ACG_ASSERT(code_len_legal, lf_gen |-> (32'(code_q[lf_idx].code_len) <= K / (1 << groups_q)),
              clk_i, rst_ni)
`endif

endmodule
