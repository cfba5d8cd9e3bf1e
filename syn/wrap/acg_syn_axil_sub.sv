// Synthesis top of the AXI4-Lite subordinate (acg_axil_sub): one instance with the interface types
// of acg_syn_pkg and its ports left open. syn/acg_unit.tcl makes the instance's module the design
// top under this module's name, so the netlist's ports are those of acg_axil_sub.
module acg_syn_axil_sub;

  import acg_syn_pkg::*;

  acg_axil_sub #(
    .axil_req_t(axil_req_t),
    .axil_rsp_t(axil_rsp_t),
    .reg_req_t (acg_pkg::reg_req_t),
    .reg_rsp_t (acg_pkg::reg_rsp_t)
  ) u_unit ();

endmodule
