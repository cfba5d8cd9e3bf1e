// Synthesis top of the correlator lane (acg_lane): one instance with the interface types of
// acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design top
// under this module's name, so the netlist's ports are those of acg_lane.
module acg_syn_lane;

  import acg_syn_pkg::*;

  acg_lane #(
    .Cfg           (Cfg),
    .slot_grant_t  (slot_grant_t),
    .slot_done_t   (slot_done_t),
    .sbuf_rd_req_t (sbuf_rd_req_t),
    .sbuf_rd_rsp_t (sbuf_rd_rsp_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .loop_upd_t    (loop_upd_t),
    .mcode_wr_t    (mcode_wr_t),
    .epoch_out_t   (epoch_out_t)
  ) u_unit ();

endmodule
