// Sample player of the acquisition harness, one per band: buffer words loaded in bulk from a
// file and written to the band buffer's write port at a programmable rate, so that the test
// moves samples once per block instead of once per sample.
//
// File: acq_play_b<Index>.hex in the simulation directory (one sbuf_word_t per line, hex), read
// with $readmemh into a buffer of Depth words whenever load_i toggles (the test writes the file
// first). Playback: a rising start_i restarts at word 0, which goes out with wr_sos_o; while
// start_i is high, word k is written once played_o = k is below limit_i (and Depth), at most
// one word every period_i cycles (0 and 1: one per cycle). The test raises limit_i to release
// more words, which lets it hold the writer behind or ahead of a job.
// Latency: a word is on wr_*_o in the cycle after the edge that chose it. Simulation only.
module acg_tb_acq_player #(
  parameter int unsigned WordBits = 80,     // bits of sbuf_word_t
  parameter int unsigned Depth    = 16384,  // buffer words
  parameter int unsigned Index    = 0       // band, names the file
) (
  input  logic                clk_i,       // core clock
  input  logic                rst_ni,      // asynchronous reset, active low
  input  logic                load_i,      // a toggle reloads the buffer from the file
  input  logic                start_i,     // rising: restart; high: play
  input  logic [        31:0] limit_i,     // words that may have been written
  input  logic [        15:0] period_i,    // cycles per word
  // Band buffer write port
  output logic                wr_valid_o,  // one word
  output logic                wr_sos_o,    // first word after the start
  output logic [WordBits-1:0] wr_word_o,
  // Status
  output logic [        31:0] played_o     // words written since the start
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  logic [WordBits-1:0] buffer[Depth];
  string file_name;

  // A toggle with no file yet (the first value the test drives) loads nothing.
  initial begin : load_file
    int fd;
    file_name = $sformatf("acq_play_b%0d.hex", Index);
    forever begin
      @(load_i);
      fd = $fopen(file_name, "r");
      if (fd != 0) begin
        $fclose(fd);
        $readmemh(file_name, buffer);
      end
    end
  end

  logic        start_q;
  logic        start_rise;
  logic [31:0] index;
  logic [15:0] wait_q;
  logic        fire;

  always_comb begin : choose_word
    start_rise = start_i && !start_q;
    index      = start_rise ? 32'd0 : played_o;
    fire       = start_i && (index < limit_i) && (index < Depth) && (start_rise || wait_q == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : playback
    if (!rst_ni) begin
      start_q    <= 1'b0;
      played_o   <= '0;
      wait_q     <= '0;
      wr_valid_o <= 1'b0;
      wr_sos_o   <= 1'b0;
      wr_word_o  <= '0;
    end else begin
      start_q    <= start_i;
      wr_valid_o <= fire;
      wr_sos_o   <= fire && (index == 32'd0);
      if (fire) begin
        wr_word_o <= buffer[index[AddrWidth-1:0]];
        played_o  <= index + 32'd1;
        wait_q    <= (period_i > 16'd1) ? period_i - 16'd1 : 16'd0;
      end else begin
        played_o <= start_i ? index : played_o;
        wait_q   <= (wait_q != '0) ? wait_q - 16'd1 : '0;
      end
    end
  end

endmodule
