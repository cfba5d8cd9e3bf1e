// Synthesis top of the register file (acg_regs): one instance with the interface types of
// acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design top
// under this module's name, so the netlist's ports are those of acg_regs.
module acg_syn_regs;

  import acg_syn_pkg::*;

  acg_regs #(
    .Cfg          (Cfg),
    .reg_req_t    (acg_pkg::reg_req_t),
    .reg_rsp_t    (acg_pkg::reg_rsp_t),
    .band_status_t(band_status_t),
    .host_cmd_t   (host_cmd_t),
    .readback_t   (readback_t),
    .mcode_wr_t   (mcode_wr_t)
  ) u_unit ();

endmodule
