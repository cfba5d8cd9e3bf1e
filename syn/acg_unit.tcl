# Yosys step of a per-unit synthesis (SYNTH_CANONICALIZE_TCL of syn/config.mk), run after the
# flow has read the sources with the wrapper syn/wrap/<DESIGN_NAME>.sv as top. The wrapper holds
# one instance, u_unit, of the unit with the types of acg_syn_pkg and open ports: the module
# elaborated for that instance replaces the wrapper and takes its name, so the design top has
# the unit's ports (struct ports as flat vectors of the same names).
#
# A part of a unit (ACG_PART, syn/config.mk) is one flow run of its own on the same sources and
# SDC (ACG_PARTS: every part of the unit). Part <name> other than "rest" makes the module
# elaborated for the unit's instance u_<name> the design top, with that module's ports; part
# "rest" keeps the unit's own module with those instances removed, their ports becoming ports of
# the top (Yosys expose -evert, named u_<name>__<port>) except the clock and reset, which the
# unit's own ports drive. The parts together hold every cell of the unit once.

set wrapper $::env(DESIGN_NAME)

# The module elaborated for one instance path (module/instance).
proc acg_inst_module {path} {
  set module [string trim [tee -q -s result.string select -list-mod $path %M]]
  if {$module eq "" || [llength $module] != 1} {
    error "acg_unit.tcl: no single module for instance $path"
  }
  return $module
}

set unit [acg_inst_module $wrapper/u_unit]
set part ""
if {[info exists ::env(ACG_PART)]} {
  set part $::env(ACG_PART)
}
set top $unit
if {$part ne ""} {
  set instances {}
  foreach name $::env(ACG_PARTS) {
    if {$name ne "rest"} {
      lappend instances u_$name
    }
  }
  if {$part eq "rest"} {
    set paths {}
    foreach instance $instances {
      acg_inst_module $unit/$instance
      lappend paths $unit/$instance
    }
    yosys expose -evert -sep __ {*}$paths
    foreach instance $instances {
      foreach port {clk_i rst_ni} {
        yosys select -assert-count 1 $unit/w:${instance}__$port
        yosys delete -port $unit/w:${instance}__$port
      }
    }
  } elseif {[lsearch -exact $instances u_$part] >= 0} {
    set top [acg_inst_module $unit/u_$part]
  } else {
    error "acg_unit.tcl: part $part is not one of $::env(ACG_PARTS)"
  }
}
yosys delete $wrapper
yosys rename $top $wrapper
yosys hierarchy -check -top $wrapper
