// Synthesis top of the group-correlator acquisition engine (acg_acq): one instance with the
// interface types of acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's
// module the design top under this module's name, so the netlist's ports are those of acg_acq. The
// parameters are those of the interface specification (interfaces page, "Group-correlator
// acquisition").
module acg_syn_acq;

  import acg_syn_pkg::*;

  acg_acq #(
    .Cfg          (Cfg),
    .band_status_t(band_status_t),
    .sbuf_rd_req_t(sbuf_rd_req_t),
    .sbuf_rd_rsp_t(sbuf_rd_rsp_t),
    .dma_rd_req_t (dma_rd_req_t),
    .dma_rd_rsp_t (dma_rd_rsp_t),
    .rec_beat_t   (rec_beat_t),
    .host_cmd_t   (host_cmd_t),
    .chan_idx_t   (chan_idx_t),
    .reg_req_t    (acg_pkg::reg_req_t),
    .reg_rsp_t    (acg_pkg::reg_rsp_t)
  ) u_unit ();

endmodule
