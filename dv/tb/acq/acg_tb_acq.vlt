`verilator_config
// Lint waivers of the acquisition unit's harness build (the project's waivers come first).

// The harness build compiles the code generator's and the lane's packages only for the LFSR
// and carrier tables the unit reads; their other constants have no reader in this build.
lint_off -rule UNUSEDPARAM -file "*rtl/codegen/acg_codegen_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/acg_lane_pkg.sv"
