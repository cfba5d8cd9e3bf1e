// Types of the acquisition-unit harness for the configuration of the file list
// (ACG_CFG_WEARABLE selects the wearable one): ACG_TYPEDEF_CORE expanded once, so that the
// harness ports can carry the interface structs (cocotb sees each as one flat vector).
`include "acg/acg_types.svh"

package acg_tb_acq_pkg;

  localparam acg_pkg::acg_cfg_t Cfg = acg_pkg::AcgCfgDefault;

  `ACG_TYPEDEF_CORE(Cfg)

endpackage
