# Timing constraints of Acadia-GNSS on ASAP7 (units: picoseconds), one file for acg_top and for
# every per-unit synthesis top (syn/wrap/, syn/config.mk), both configurations.
#
# Clocks: one sample clock per RF port (81.84 MHz), core 409.2 MHz, bus 400 MHz, all mutually
# asynchronous (integration guide, Clocks). Every crossing is a common cell; the constraint of
# each cell (common cells page, Constraints for synthesis) is a maximum delay of one
# period of the receiving or of the launching clock, with no hold check. This file applies the
# shorter of the two periods to every path between two clocks, which satisfies every row of
# that table (gray pointers launched by the faster clock included). The clocks are not put in
# asynchronous clock groups: that exception is a false path, which would override the maximum
# delays. I/O delays are 30 % of the period of the clock that owns each port.
#
# A unit top has the unit's own ports. Its clocks are the clock ports it has (clk_core_i, or
# clk_i for the core-clock units; clk_bus_i; rf_clk_i[p]); its bus-side ports are on the bus
# clock, each RF port's pins and sample reset on that port's sample clock, and every other data
# port on the core clock. The reset inputs of a unit come from a reset synchronizer of the
# owning clock in acg_top and are constrained as data ports of that clock; the reset inputs of
# acg_top are asynchronous.

set core_period 2443.8
set bus_period  2500.0
set rf_period   12218.9
set io_share    0.3

set design [current_design]
set is_top [expr {$design eq "acg_top"}]

# Ports matching any of the glob patterns (none is an empty list).
proc acg_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

# The ports of a list with the given direction (input or output).
proc acg_dir {ports direction} {
  set result {}
  foreach port $ports {
    if {[get_property $port direction] eq $direction} {
      lappend result $port
    }
  }
  return $result
}

# Input and output delays of io_share of a clock's period on the inputs and outputs of a list.
proc acg_io_delay {clock period ports} {
  set delay [expr {$::io_share * $period}]
  set inputs [acg_dir $ports input]
  set outputs [acg_dir $ports output]
  if {[llength $inputs] > 0} {
    set_input_delay $delay -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay $delay -clock $clock $outputs
  }
}

# Bit of a port bus; a one-bit bus is a scalar port in the netlist.
proc acg_port_bit {name index} {
  set bit [get_ports -quiet "$name\[$index\]"]
  if {[llength $bit] == 0 && $index == 0} {
    set bit [get_ports -quiet $name]
  }
  return $bit
}

# ---- Clocks --------------------------------------------------------------------------------
set clock_periods {}
set core_clock_port [acg_ports {clk_core_i clk_i}]
if {[llength $core_clock_port] > 0} {
  create_clock -name clk_core -period $core_period $core_clock_port
  lappend clock_periods clk_core $core_period
}
set bus_clock_port [acg_ports clk_bus_i]
if {[llength $bus_clock_port] > 0} {
  create_clock -name clk_bus -period $bus_period $bus_clock_port
  lappend clock_periods clk_bus $bus_period
}

# One sample clock per RF port (four at most).
set rf_clocks {}
for {set port 0} {$port < 4} {incr port} {
  set clock_port [acg_port_bit rf_clk_i $port]
  if {[llength $clock_port] == 0} {
    break
  }
  create_clock -name clk_rf_$port -period $rf_period $clock_port
  lappend rf_clocks clk_rf_$port
  lappend clock_periods clk_rf_$port $rf_period
}
set num_ports [llength $rf_clocks]

# ---- Functional mode -----------------------------------------------------------------------
# test_mode_i is static and low in functional mode (scan only): the reset synchronizers are
# not bypassed, so each reset input reaches only the clear pins of its synchronizer chain.
set test_mode [acg_ports test_mode_i]
if {[llength $test_mode] > 0} {
  set_case_analysis 0 $test_mode
}

# ---- Clock-domain crossings ----------------------------------------------------------------
# Maximum delay of the shorter period, clock latency ignored (data path only), between every
# ordered pair of clocks; no hold check, as the receiving side samples a synchronized pointer,
# toggle or request and never the raw value in the launching cycle.
proc acg_crossing {from_clock to_clock delay} {
  set_max_delay $delay -ignore_clock_latency \
    -from [get_clocks $from_clock] -to [get_clocks $to_clock]
  set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
}

foreach {from_clock from_period} $clock_periods {
  foreach {to_clock to_period} $clock_periods {
    if {$from_clock ne $to_clock} {
      acg_crossing $from_clock $to_clock [expr {min($from_period, $to_period)}]
    }
  }
}

# ---- I/O delays ----------------------------------------------------------------------------
# Asynchronous inputs. Each goes straight to the first flop of a synchronizer (acg_sync,
# acg_rst_sync) and has no timing relation to any clock; the input delay only keeps the port
# constrained in the reports, the false path removes the meaningless check. At acg_top the
# reset inputs are among them; at a unit top only the capture strobe and the Q-Channel request.
set async_patterns {time_capture_i qreq_ni}
if {$is_top} {
  lappend async_patterns rst_core_ni rst_bus_ni rf_rst_ni*
}
set async_inputs [acg_ports $async_patterns]
if {[llength $async_inputs] > 0} {
  set_input_delay [expr {$io_share * $core_period}] -clock clk_core $async_inputs
  set_false_path -from $async_inputs
}

# Bus clock: the AXI4-Lite subordinate and AXI4 manager pins (acg_top), the AXI4-Lite
# request and response (acg_axil_sub), the AXI4 manager request and response (acg_dma), and the
# bus reset of a unit.
set bus_ports [acg_ports {s_axil_*_i s_axil_*_o m_axi_*_i m_axi_*_o axil_req_i axil_rsp_o \
  axi_req_o axi_rsp_i}]
if {!$is_top} {
  lappend bus_ports {*}[acg_ports rst_bus_ni]
}
acg_io_delay clk_bus $bus_period $bus_ports

# RF sample ports: port p's valid and its I and Q bits (and at a unit top its synchronized
# sample reset) on clk_rf_p.
set rf_ports {}
if {$num_ports > 0} {
  set sample_bits 0
  while {[llength [acg_port_bit rf_i_i $sample_bits]] > 0} {
    incr sample_bits
  }
  set sample_bits [expr {$sample_bits / $num_ports}]
  for {set port 0} {$port < $num_ports} {incr port} {
    set port_pins [acg_port_bit rf_valid_i $port]
    if {!$is_top} {
      lappend port_pins [acg_port_bit rf_rst_ni $port]
    }
    for {set bit [expr {$port * $sample_bits}]} {$bit < ($port + 1) * $sample_bits} {incr bit} {
      lappend port_pins [acg_port_bit rf_i_i $bit] [acg_port_bit rf_q_i $bit]
    }
    acg_io_delay clk_rf_$port $rf_period $port_pins
    lappend rf_ports {*}$port_pins
  }
}

# Core clock: every other port that is not a clock or test_mode_i (at acg_top: the interrupts
# and the Q-Channel answers, core-clock flops). Ports are compared by name without the bit
# index, as a bus port may be listed whole or by bit.
proc acg_base_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

set skip [dict create]
foreach port [concat $core_clock_port $bus_clock_port [acg_ports rf_clk_i*] $test_mode \
  $async_inputs $bus_ports $rf_ports] {
  dict set skip [acg_base_name $port] 1
}
set other_ports {}
foreach port [get_ports *] {
  if {![dict exists $skip [acg_base_name $port]]} {
    lappend other_ports $port
  }
}
acg_io_delay clk_core $core_period $other_ports
