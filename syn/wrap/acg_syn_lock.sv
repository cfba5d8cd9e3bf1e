// Synthesis top of the lock, C/N0 and bit-sync unit (acg_lock): one instance with the interface
// types of acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the
// design top under this module's name, so the netlist's ports are those of acg_lock.
module acg_syn_lock;

  import acg_syn_pkg::*;

  acg_lock #(
    .Cfg         (Cfg),
    .epoch_out_t (epoch_out_t),
    .lock_epoch_t(lock_epoch_t),
    .chan_idx_t  (chan_idx_t),
    .reg_req_t   (acg_pkg::reg_req_t),
    .reg_rsp_t   (acg_pkg::reg_rsp_t)
  ) u_unit ();

endmodule
