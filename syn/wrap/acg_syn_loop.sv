// Synthesis top of the tracking-loop engine (acg_loop): one instance with the interface types of
// acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design top
// under this module's name, so the netlist's ports are those of acg_loop.
module acg_syn_loop;

  import acg_syn_pkg::*;

  acg_loop #(
    .Cfg           (Cfg),
    .lock_epoch_t  (lock_epoch_t),
    .epoch_rec_in_t(epoch_rec_in_t),
    .loop_upd_t    (loop_upd_t),
    .reg_req_t     (acg_pkg::reg_req_t),
    .reg_rsp_t     (acg_pkg::reg_rsp_t)
  ) u_unit ();

endmodule
