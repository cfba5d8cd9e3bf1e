# Post-synthesis timing of acg_top or of one unit top, run by `make synth` through the OpenROAD
# flow's `run` target after its synthesis step (the flow's variables give the files and
# corners).
# Per clock (capture clock = path group), at the slow corner: worst setup slack and the ten
# worst paths (slack, required and arrival time, logic depth in cells, start and end); the same
# for the clock-domain crossings (group "path delay"); the worst setup slack by unit of the end
# point. At each corner: the five worst hold paths, worst setup and hold slack. Before
# placement there are no wires and no clock tree, and reset nets are unbuffered: the figures are
# the logic's. Writes REPORTS_DIR/acg_timing.rpt (cells and area: synth_stat.txt) and
# REPORTS_DIR/acg_summary.txt: one line with cells, area and flops (from synth_stat.txt), the
# worst setup slack of each clock and of the crossings at the slow corner, whether every port
# has a delay, the design-rule violations and, where there are any, the worst slack after
# electrical repair, and the minutes since the run started (ACG_START_TIME); for the
# acquisition engine also its figure of merit.

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(ACG_ROOT)/syn/acg_sta.tcl
load_design 1_synth.odb 1_synth.sdc

# Data pins only: the reset nets are not buffered before placement, so recovery and removal
# checks would report their unbuffered fanout, not the design.
sta::set_recovery_removal_checks_enabled 0

set report [open $::env(REPORTS_DIR)/acg_timing.rpt w]
set setup_corner $::env(CORNER)

puts $report "Post-synthesis timing (units ps), design $::env(DESIGN_NICKNAME)"
puts $report ""

set io_check [acg_io_check]
if {$io_check eq ""} {
  puts $report "ports without input or output delay: none"
  set io_delays all
} else {
  puts $report "ports without input or output delay:\n$io_check"
  set io_delays missing
}
puts $report ""
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_full_name $clock]
}
lappend groups "path delay"
foreach group $groups {
  set ends [acg_worst max $setup_corner 10 $group]
  if {[llength $ends] == 0} {
    puts $report "group $group: no constrained path"
    puts $report ""
    continue
  }
  puts $report [format "group %s, corner %s: worst setup slack %s" $group $setup_corner \
    [acg_ps [[lindex $ends 0] slack]]]
  puts $report [format "  %-9s %-9s %-9s %-5s %s" slack required arrival depth "start -> end"]
  foreach path_end $ends {
    lassign [acg_path_summary [$path_end path]] start end depth
    puts $report [format "  %-9s %-9s %-9s %-5d %s -> %s" [acg_ps [$path_end slack]] \
      [acg_ps [$path_end data_required_time]] [acg_ps [$path_end data_arrival_time]] $depth \
      $start $end]
  }
  puts $report ""
}

# Worst setup slack per group at the slow corner, for the summary line.
set summary_slack [dict create]
foreach group $groups {
  set ends [acg_worst max $setup_corner 1 $group]
  if {[llength $ends] > 0} {
    dict set summary_slack $group [acg_ps [[lindex $ends 0] slack]]
  } else {
    dict set summary_slack $group none
  }
}

# Unit of an end point: its top-level instance (with the generate scope) and, where the next
# level is an instance too, that sub-block; end points at the top level are ports or top flops.
proc acg_unit {name} {
  set parts [split $name .]
  if {[llength $parts] == 1} {
    return "(top level)"
  }
  set unit [lindex $parts 0]
  set next 1
  if {[string match gen_* $unit]} {
    append unit ".[lindex $parts 1]"
    set next 2
  }
  if {$next < [llength $parts] - 1 && [string match u_* [lindex $parts $next]]} {
    append unit ".[lindex $parts $next]"
  }
  return $unit
}

# Worst setup slack by unit of the end point, every end point of each clock.
foreach clock [all_clocks] {
  set group [get_full_name $clock]
  set worst [dict create]
  foreach path_end [acg_worst max $setup_corner 1000000 $group] {
    set unit [acg_unit [get_full_name [$path_end pin]]]
    if {![dict exists $worst $unit]} {
      dict set worst $unit [acg_ps [$path_end slack]]
    }
  }
  puts $report "group $group, corner $setup_corner: worst setup slack by unit of the end point"
  dict for {unit slack} $worst {
    puts $report [format "  %-9s %s" $slack $unit]
  }
  puts $report ""
}

# Hold before the clock tree (ideal clocks): the five worst paths at each corner.
foreach corner $::env(CORNERS) {
  puts $report "hold, corner $corner:"
  foreach path_end [acg_worst min $corner 5] {
    lassign [acg_path_summary [$path_end path]] start end depth
    puts $report [format "  %-9s %-5d %s -> %s" [acg_ps [$path_end slack]] $depth $start $end]
  }
  puts $report ""
}

# A search invalidates the path ends of the previous one: read each slack at once.
foreach corner $::env(CORNERS) {
  set setup [acg_ps [[lindex [acg_worst max $corner 1] 0] slack]]
  set hold [acg_ps [[lindex [acg_worst min $corner 1] 0] slack]]
  puts $report [format "corner %s: worst setup slack %s, worst hold slack %s" $corner $setup \
    $hold]
}
# ---- After electrical repair ------------------------------------------------------------------
# Synthesis leaves high-fanout nets unbuffered (a RAM macro address or a select that reaches
# every macro of a bank): ABC maps for a fixed small load, so such a net's transition and load
# can be many times the library's limits, which the flow repairs (repair_design: buffering and
# sizing) before any timing repair. Where the netlist has max-transition or max-capacitance
# violations, it is repaired here with repair_design -pre_placement (buffering by gain, no wire
# model) and the worst setup slack of each group is reported again with the worst path; the
# repaired netlist is not written. The figures above stay those of the synthesized netlist.
set drv_slew [sta::max_slew_violation_count]
set drv_cap [sta::max_capacitance_violation_count]
puts $report [format "design-rule violations of the synthesized netlist: max transition %d,\
 max capacitance %d" $drv_slew $drv_cap]
set repaired_slack [dict create]
if {$drv_slew + $drv_cap > 0} {
  repair_design -pre_placement
  puts $report [format "after repair_design -pre_placement: max transition %d,\
 max capacitance %d" \
    [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]]
  foreach group $groups {
    set ends [acg_worst max $setup_corner 1 $group]
    if {[llength $ends] == 0} {
      continue
    }
    set path_end [lindex $ends 0]
    set slack [acg_ps [$path_end slack]]
    dict set repaired_slack $group $slack
    lassign [acg_path_summary [$path_end path]] start end depth
    puts $report [format "  group %s, corner %s: worst setup slack %s, %d cells, %s -> %s" \
      $group $setup_corner $slack $depth $start $end]
  }
}
puts $report ""
close $report
report_design_area

# ---- Summary line ------------------------------------------------------------------------------
# Cells, area (um^2, macros included), macro area (the fakeram and fakeregfile instances, at
# their Liberty area) and flops (cells of the platform's DFF* flip-flops) from the flow's
# synthesis statistics of the design top.
proc acg_stat {file} {
  set stat [open $file r]
  set text [read $stat]
  close $stat
  set cells ""
  set area ""
  set flops 0
  set macro_area 0.0
  foreach line [split $text "\n"] {
    if {$cells eq "" && [regexp {^\s*([0-9]+)\s+[0-9.eE+-]*\s*cells$} $line -> count]} {
      set cells $count
    } elseif {[regexp {^\s*([0-9]+)\s+[0-9.eE+-]*\s*(DFF\S*)$} $line -> count cell]} {
      incr flops $count
    } elseif {[regexp {^\s*([0-9]+)\s+[0-9.eE+-]*\s*(fake\S*)$} $line -> count cell]} {
      set cell_area [get_property [lindex [get_lib_cells */$cell] 0] area]
      set macro_area [expr {$macro_area + $count * $cell_area}]
    }
    if {[regexp {Chip area for (?:top )?module '\\?([^']+)': ([0-9.]+)} $line -> module value]} {
      if {$module eq $::env(DESIGN_NAME)} {
        set area $value
      }
    }
  }
  if {$cells eq "" || $area eq ""} {
    error "timing.tcl: no cell count or chip area of $::env(DESIGN_NAME) in $file"
  }
  return [list $cells $area $macro_area $flops]
}

lassign [acg_stat $::env(REPORTS_DIR)/synth_stat.txt] cells area macro_area flops
# A part of a unit (syn/config.mk, ACG_PART) is named <unit>.<part>.
set part ""
if {[info exists ::env(ACG_PART)]} {
  set part $::env(ACG_PART)
}
set run_name $::env(ACG_UNIT)
if {$part ne ""} {
  append run_name ".$part"
}
set line [format "SYNTH %s %s cells %d area_um2 %.1f macro_area_um2 %.1f flops %d" \
  $::env(ACG_CONFIG) $run_name $cells $area $macro_area $flops]
dict for {group slack} $summary_slack {
  append line [format " slack_%s %s" [string map {" " _} $group] $slack]
}
append line " io_delays $io_delays drv [expr {$drv_slew + $drv_cap}]"
dict for {group slack} $repaired_slack {
  append line [format " repaired_slack_%s %s" [string map {" " _} $group] $slack]
}
if {[info exists ::env(ACG_START_TIME)]} {
  append line [format " minutes %.1f" [expr {([clock seconds] - $::env(ACG_START_TIME)) / 60.0}]]
}
set lines [list $line]

# Acquisition figure of merit: gate equivalents per parallel search bin, the synthesized area
# (macros included) in NAND2x1_ASAP7_75t_R areas divided by the bins searched in parallel
# (gc_sections * gc_taps * doppler_bins of the configuration, read from rtl/pkg/acg_pkg.sv).
# Target: the group-correlator architecture's 0.021 kilo-gates per bin (Design and silicon area
# optimization of time-domain GNSS receiver baseband architectures, section 5.2, Table 14).
# A part's run gives the NAND2 area and the bins on its summary line instead; the unit's figure
# is formed from the sum of its parts (syn/acg_parts.tcl).
if {$::env(ACG_UNIT) eq "acg_acq"} {
  set nand2 [get_property [lindex [get_lib_cells */NAND2x1_ASAP7_75t_R] 0] area]
  set pkg [open [file join $::env(ACG_ROOT) rtl pkg acg_pkg.sv] r]
  set pkg_text [read $pkg]
  close $pkg
  set cfg_name [expr {$::env(ACG_CONFIG) eq "handset" ? "AcgCfgHandset" : "AcgCfgWearable"}]
  set pattern "$cfg_name = '"
  append pattern {\{([^\}]*)\}}
  if {![regexp $pattern $pkg_text -> fields]} {
    error "timing.tcl: $cfg_name not found in acg_pkg.sv"
  }
  set bins 1
  foreach field {gc_sections gc_taps doppler_bins} {
    if {![regexp "$field:\\s*(\\d+)" $fields -> value]} {
      error "timing.tcl: $field of $cfg_name not found in acg_pkg.sv"
    }
    set bins [expr {$bins * $value}]
  }
  if {$part ne ""} {
    lset lines 0 "[lindex $lines 0] [format "nand2_um2 %.5f bins %d" $nand2 $bins]"
  } else {
    set ge_per_bin [expr {$area / $nand2 / $bins}]
    lappend lines [format "FIGURE acq_ge_per_bin %.2f GE target <21" $ge_per_bin]
    lappend lines [format "  (%.1f um^2 / %.5f um^2 NAND2x1_ASAP7_75t_R / %d bins; macros %.1f\
 um^2, %.2f GE per bin without them)" $area $nand2 $bins $macro_area \
      [expr {($area - $macro_area) / $nand2 / $bins}]]
  }
}

set summary [open $::env(REPORTS_DIR)/acg_summary.txt w]
puts $summary [join $lines "\n"]
close $summary
