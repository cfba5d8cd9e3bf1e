# Yosys step of a per-unit synthesis (SYNTH_CANONICALIZE_TCL of syn/config.mk), run after the
# flow has read the sources with the wrapper syn/wrap/<DESIGN_NAME>.sv as top. The wrapper holds
# one instance, u_unit, of the unit with the types of acg_syn_pkg and open ports: the module
# elaborated for that instance replaces the wrapper and takes its name, so the design top has
# the unit's ports (struct ports as flat vectors of the same names).

set wrapper $::env(DESIGN_NAME)
set unit [string trim [tee -q -s result.string select -list-mod $wrapper/u_unit %M]]
if {$unit eq "" || [llength $unit] != 1} {
  error "acg_unit.tcl: $wrapper has no single unit instance u_unit"
}
yosys delete $wrapper
yosys rename $unit $wrapper
yosys hierarchy -check -top $wrapper
