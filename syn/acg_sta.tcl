# Procedures shared by syn/timing.tcl (after synthesis), syn/dont_touch.tcl (before the floorplan)
# and syn/signoff.tcl (after routing).

proc acg_ps {time} {
  return [sta::format_time $time 1]
}

# Worst path ends of one group (capture clock, or "path delay" for the clock-domain crossings)
# or of all groups (empty group) at one corner.
proc acg_worst {delay corner count {group ""}} {
  set args [list -path_delay $delay -scenes $corner -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack]
  if {$group ne ""} {
    lappend args -path_group [list $group]
  }
  return [find_timing_paths {*}$args]
}

# Start point, end point and logic depth (cells between them) of a path. The pins of a path
# run from the end back to the clock source; the launch is the last register clock pin.
proc acg_path_summary {path} {
  set pins [lreverse [$path pins]]
  set launch 0
  for {set index 0} {$index < [llength $pins]} {incr index} {
    if {[get_property [lindex $pins $index] is_register_clock]} {
      set launch $index
    }
  }
  set start [lindex $pins $launch]
  set end [lindex $pins end]
  set cells {}
  foreach pin [lrange $pins [expr {$launch + 1}] end-1] {
    set inst [$pin instance]
    if {$inst ne "NULL" && $inst ne [$start instance] && [lsearch -exact $cells $inst] < 0} {
      lappend cells $inst
    }
  }
  return [list [get_full_name $start] [get_full_name $end] [llength $cells]]
}

# The ports without an input or output delay, as OpenSTA lists them (empty: every port has one,
# the SDC's rule).
proc acg_io_check {} {
  sta::redirect_string_begin
  check_setup -verbose -no_input_delay -no_output_delay
  return [string trim [sta::redirect_string_end]]
}

# The stage flops of the ASAP7 synchronizer chains (rtl/tech/asap7/acg_tech_sync.sv, instances
# <chain>.gen_stage[k].i_stage) by chain: chain name -> stage number -> instance.
proc acg_sync_stages {block} {
  set stages [dict create]
  foreach inst [$block getInsts] {
    regsub -all {\\} [$inst getName] {} name
    if {[regexp {^(.*)gen_stage\[([0-9]+)\]\.i_stage$} $name -> chain stage]} {
      dict set stages $chain $stage $inst
    }
  }
  return $stages
}
