// Synthesis top of the channel scheduler of lane 0 (acg_sched): one instance with the interface
// types of acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the
// design top under this module's name, so the netlist's ports are those of acg_sched.
module acg_syn_sched;

  import acg_syn_pkg::*;

  acg_sched #(
    .Cfg           (Cfg),
    .host_cmd_t    (host_cmd_t),
    .readback_t    (readback_t),
    .chan_ram_cmd_t(chan_ram_cmd_t),
    .chan_rdback_t (chan_rdback_t),
    .slot_grant_t  (slot_grant_t),
    .slot_done_t   (slot_done_t),
    .band_status_t (band_status_t),
    .loop_upd_t    (loop_upd_t),
    .LaneIdx       (0)
  ) u_unit ();

endmodule
