# Summary of a unit synthesized as parts (syn/config.mk, ACG_PARTS), run by `make synth` with
# tclsh after every part's flow run:
#   tclsh syn/acg_parts.tcl <config> <unit> <start time, s> <unit summary> <part summary>...
# Each part summary is the acg_summary.txt of one part's run (syn/timing.tcl), whose first line
# is "SYNTH <config> <unit>.<part>" and then key-value pairs. The unit's line sums the cells,
# area, macro area, flops and design-rule violations of the parts, takes per clock the worst
# setup slack over the parts that have that clock (before and after the electrical repair: a
# part without a repair counts with its slack as synthesized), io_delays "all" only when every
# part has all, and the minutes since <start time>. For the acquisition engine it adds the
# figure of merit of syn/timing.tcl, from the summed area. A missing part summary or field is
# an error: the unit's summary is then not written.

if {$argc < 5} {
  error "usage: tclsh acg_parts.tcl config unit start_time unit_summary part_summary..."
}
lassign $argv config unit start_time out_file
set part_files [lrange $argv 4 end]

# Key-value pairs of a part's SYNTH line, with the part's name under "name".
proc acg_read_part {file config unit} {
  set fh [open $file r]
  set line [lindex [split [read $fh] "\n"] 0]
  close $fh
  set words [regexp -all -inline {\S+} $line]
  if {[llength $words] < 3 || [lindex $words 0] ne "SYNTH"} {
    error "acg_parts.tcl: $file has no SYNTH line"
  }
  if {[lindex $words 1] ne $config || ![string match "$unit.*" [lindex $words 2]]} {
    error "acg_parts.tcl: $file is not a part of $config $unit"
  }
  set pairs [lrange $words 3 end]
  if {[llength $pairs] % 2 != 0} {
    error "acg_parts.tcl: unpaired field in $file"
  }
  set fields [dict create {*}$pairs]
  dict set fields name [lindex $words 2]
  foreach key {cells area_um2 macro_area_um2 flops io_delays drv} {
    if {![dict exists $fields $key]} {
      error "acg_parts.tcl: no $key in $file"
    }
  }
  return $fields
}

proc acg_min {current value} {
  if {$current eq "none" || $value < $current} {
    return $value
  }
  return $current
}

set parts {}
foreach file $part_files {
  lappend parts [acg_read_part $file $config $unit]
}

set cells 0
set area 0.0
set macro_area 0.0
set flops 0
set drv 0
set io_delays all
set slack [dict create]
set repaired [dict create]
set any_repair 0
foreach part $parts {
  incr cells [dict get $part cells]
  set area [expr {$area + [dict get $part area_um2]}]
  set macro_area [expr {$macro_area + [dict get $part macro_area_um2]}]
  incr flops [dict get $part flops]
  incr drv [dict get $part drv]
  if {[dict get $part io_delays] ne "all"} {
    set io_delays missing
  }
  dict for {key value} $part {
    if {[string match slack_* $key]} {
      set group [string range $key 6 end]
      if {![dict exists $slack $group]} {
        dict set slack $group none
        dict set repaired $group none
      }
      if {$value ne "none"} {
        dict set slack $group [acg_min [dict get $slack $group] $value]
        set after $value
        if {[dict exists $part repaired_slack_$group]} {
          set after [dict get $part repaired_slack_$group]
          set any_repair 1
        }
        dict set repaired $group [acg_min [dict get $repaired $group] $after]
      }
    }
  }
}

set line [format "SYNTH %s %s cells %d area_um2 %.1f macro_area_um2 %.1f flops %d" $config \
  $unit $cells $area $macro_area $flops]
dict for {group value} $slack {
  append line " slack_$group $value"
}
append line " io_delays $io_delays drv $drv"
if {$any_repair} {
  dict for {group value} $repaired {
    if {$value ne "none"} {
      append line " repaired_slack_$group $value"
    }
  }
}
append line [format " minutes %.1f parts %d" [expr {([clock seconds] - $start_time) / 60.0}] \
  [llength $parts]]
set lines [list $line]

if {$unit eq "acg_acq"} {
  set nand2 ""
  set bins ""
  foreach part $parts {
    foreach key {nand2_um2 bins} {
      if {![dict exists $part $key]} {
        error "acg_parts.tcl: no $key in the summary of [dict get $part name]"
      }
    }
    if {$nand2 eq ""} {
      set nand2 [dict get $part nand2_um2]
      set bins [dict get $part bins]
    } elseif {$nand2 != [dict get $part nand2_um2] || $bins != [dict get $part bins]} {
      error "acg_parts.tcl: the parts disagree on the NAND2 area or the bins"
    }
  }
  lappend lines [format "FIGURE acq_ge_per_bin %.2f GE target <21" \
    [expr {$area / $nand2 / $bins}]]
  lappend lines [format "  (%.1f um^2 / %.5f um^2 NAND2x1_ASAP7_75t_R / %d bins; macros %.1f\
 um^2, %.2f GE per bin without them)" $area $nand2 $bins $macro_area \
    [expr {($area - $macro_area) / $nand2 / $bins}]]
}
foreach part $parts {
  lappend lines "  part [dict get $part name]: [dict get $part cells] cells,\
 [dict get $part area_um2] um^2, [dict get $part flops] flops"
}

set fh [open $out_file w]
puts $fh [join $lines "\n"]
close $fh
