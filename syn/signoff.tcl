# Sign-off of one routed unit (or part) of `make pnr`, run through the OpenROAD flow's `run`
# target after its `route` step. Parasitics are extracted from the routed wires (OpenRCX, the
# platform's rules); clocks are propagated; recovery and removal checks are on, so the reset
# nets (buffered by the flow) are timed like data. The criteria of the requirements, each of
# which fails the unit when it is not met or cannot be read:
#   routed       every net routed (design_is_routed)
#   drc          no violation in the detailed router's report (5_route_drc.rpt, which must exist)
#   setup, hold  worst slack >= 0 at each corner of CORNERS (WC, BC), recovery and removal
#                included; the total negative slack is reported with it
#   recovery     at least one recovery check timed (every unit has reset control state)
#   io_delays    every port has an input or output delay
#   sync         every synchronizer flop still the platform's set/reset flop, every net
#                between two stages dont_touch (syn/dont_touch.tcl)
# Writes REPORTS_DIR/acg_signoff.rpt (the worst setup and hold path of each corner) and
# REPORTS_DIR/acg_pnr.txt: one line "PNR <config> <unit> PASS|FAIL <key value>...", the failed
# criteria after "failed".

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(ACG_ROOT)/syn/acg_sta.tcl
load_design 5_route.odb 5_route.sdc

set failed {}
set fields {}

# ---- Cells and area (physical-only cells: taps, fill, decaps excluded) --------------------
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isFiller] && [[$inst getMaster] getType] ni {CORE_WELLTAP CORE_SPACER \
    ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
  }
}
sta::redirect_string_begin
report_design_area
set area_text [sta::redirect_string_end]
if {![regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area_text -> area util]} {
  error "signoff.tcl: no design area in '$area_text'"
}
lappend fields cells $cells area_um2 $area util_pct $util

# ---- Routing and the router's DRC report --------------------------------------------------
set routed [expr {[design_is_routed] ? "yes" : "no"}]
lappend fields routed $routed
if {$routed ne "yes"} {
  lappend failed routed
}
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set fh [open $drc_file r]
  set drc [regexp -all -line {^\s*violation type:} [read $fh]]
  close $fh
} else {
  set drc missing
}
lappend fields drc $drc
if {$drc ne "0"} {
  lappend failed drc
}

# ---- Timing -----------------------------------------------------------------------------------
if {[env_var_exists_and_non_empty RCX_RULES]} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/acg_signoff.spef
  read_spef $::env(RESULTS_DIR)/acg_signoff.spef
  lappend fields parasitics rcx
} else {
  estimate_parasitics -global_routing
  lappend fields parasitics grt
  lappend failed parasitics
}
set_propagated_clock [all_clocks]
sta::set_recovery_removal_checks_enabled 1

set report [open $::env(REPORTS_DIR)/acg_signoff.rpt w]
puts $report "Routed timing (units ps), design $::env(DESIGN_NICKNAME), propagated clocks,\
 extracted parasitics, recovery and removal checked"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [acg_worst $delay $corner 1]
    if {[llength $ends] == 0} {
      lappend fields ${check}_wns_$corner none
      lappend failed ${check}_$corner
      continue
    }
    set path_end [lindex $ends 0]
    set wns [$path_end slack]
    lassign [acg_path_summary [$path_end path]] start end depth
    puts $report [format "%s, corner %s: worst slack %s, %d cells, %s -> %s" $check $corner \
      [acg_ps $wns] $depth $start $end]
    set tns [sta::total_negative_slack -scene $corner -$delay]
    lappend fields ${check}_wns_$corner [acg_ps $wns] ${check}_tns_$corner [format %.1f $tns]
    if {$wns < 0} {
      lappend failed ${check}_$corner
    }
  }
}
# Recovery checks (reset release) of the slow corner: their worst slack is within the setup
# figure above; reported apart to show that they were timed.
set recovery [find_timing_paths -path_delay max -scenes $::env(CORNER) -group_path_count 1 \
  -endpoint_path_count 1 -path_group [list asynchronous]]
if {[llength $recovery] == 0} {
  lappend fields recovery_wns none
  lappend failed recovery
} else {
  set path_end [lindex $recovery 0]
  lassign [acg_path_summary [$path_end path]] start end depth
  puts $report [format "recovery, corner %s: worst slack %s, %d cells, %s -> %s" \
    $::env(CORNER) [acg_ps [$path_end slack]] $depth $start $end]
  lappend fields recovery_wns [acg_ps [$path_end slack]]
}

set io_check [acg_io_check]
if {$io_check eq ""} {
  lappend fields io_delays all
} else {
  puts $report "ports without input or output delay:\n$io_check"
  lappend fields io_delays missing
  lappend failed io_delays
}
close $report

# ---- Synchronizers -----------------------------------------------------------------------------
# Every stage flop still the platform's set/reset flop, every net between two stages still
# dont_touch and still the one net from the stage to the next (syn/dont_touch.tcl).
set sync_flops 0
set sync_bad 0
dict for {chain chain_stages} [acg_sync_stages $block] {
  dict for {stage inst} $chain_stages {
    incr sync_flops
    if {[[$inst getMaster] getName] ne "DFFASRHQNx1_ASAP7_75t_R"} {
      incr sync_bad
    }
    set next_stage [expr {$stage + 1}]
    if {[dict exists $chain_stages $next_stage]} {
      set net [[$inst findITerm QN] getNet]
      set next [[dict get $chain_stages $next_stage] findITerm D]
      if {$net eq "NULL" || ![$net isDoNotTouch] || [$next getNet] ne $net} {
        incr sync_bad
      }
    }
  }
}
lappend fields sync_flops $sync_flops sync_bad $sync_bad
if {$sync_bad > 0} {
  lappend failed sync
}

# ---- Summary line -------------------------------------------------------------------------------
set name $::env(ACG_UNIT)
if {[info exists ::env(ACG_PART)] && $::env(ACG_PART) ne ""} {
  append name ".$::env(ACG_PART)"
}
set line "PNR $::env(ACG_CONFIG) $name [expr {[llength $failed] == 0 ? "PASS" : "FAIL"}] $fields"
if {[info exists ::env(ACG_START_TIME)]} {
  append line [format " minutes %.1f" [expr {([clock seconds] - $::env(ACG_START_TIME)) / 60.0}]]
}
if {[llength $failed] > 0} {
  append line " failed [join $failed ,]"
}
set fh [open $::env(REPORTS_DIR)/acg_pnr.txt w]
puts $fh $line
close $fh
puts $line
