// Synthesis top of the band sample buffer (acg_sbuf): one instance with the interface types of
// acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design top
// under this module's name, so the netlist's ports are those of acg_sbuf.
module acg_syn_sbuf;

  import acg_syn_pkg::*;

  acg_sbuf #(
    .Cfg          (Cfg),
    .sbuf_word_t  (sbuf_word_t),
    .sbuf_rd_req_t(sbuf_rd_req_t),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
    .band_status_t(band_status_t)
  ) u_unit ();

endmodule
