// Synthesis top of the snapshot capture unit (acg_snap): one instance with the interface types of
// acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design top
// under this module's name, so the netlist's ports are those of acg_snap.
module acg_syn_snap;

  import acg_syn_pkg::*;

  acg_snap #(
    .Cfg          (Cfg),
    .band_status_t(band_status_t),
    .sbuf_rd_req_t(sbuf_rd_req_t),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
    .rec_beat_t   (rec_beat_t),
    .reg_req_t    (acg_pkg::reg_req_t),
    .reg_rsp_t    (acg_pkg::reg_rsp_t)
  ) u_unit ();

endmodule
