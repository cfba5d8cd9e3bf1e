// Interface types of the per-unit synthesis tops (syn/wrap/acg_syn_<unit>.sv), declared as
// acg_top declares them, for the configuration that the file list selects.
//
// Synthesis only: each wrapper passes these types to one unit instance; syn/acg_unit.tcl then
// makes that instance's module the design top, so a unit's netlist has the unit's own ports.
`include "acg/typedef.svh"
`include "acg/acg_types.svh"

package acg_syn_pkg;

  localparam acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault;

  `ACG_TYPEDEF_CORE(Cfg)
  `ACG_AXIL_TYPEDEF_ALL(axil, logic [acg_pkg::AxilAddrWidth-1:0], logic [31:0], logic [3:0])
  `ACG_AXI_TYPEDEF_ALL(axi, logic [acg_pkg::AxiAddrWidth-1:0], logic [acg_pkg::AxiIdWidth-1:0],
                       logic [acg_pkg::AxiDataWidth-1:0], logic [acg_pkg::AxiStrbWidth-1:0])

endpackage
