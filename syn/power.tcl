# ARGUMENTS
# Static timing tools take no script arguments, so the inputs come from the
# environment: POWER_NETLIST, POWER_VCD, POWER_SCOPE, POWER_LIBS, POWER_RUN
# and POWER_REPORT.
foreach name {POWER_NETLIST POWER_VCD POWER_SCOPE POWER_LIBS POWER_RUN POWER_REPORT} {
  if {![info exists ::env($name)]} {
    puts "Error: $name is not set"
    exit 1
  }
}

# DESIGN
foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design tw_tdc
create_clock -name i_clk -period 1739 [get_ports i_clk]
set_propagated_clock [get_clocks i_clk]

# ACTIVITY
read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

# UNITS
# Hierarchical instances are summed in one call each, far faster than cell
# by cell. A unit's own power is its instance less its child instances, and
# it counts for the innermost instance named u_* on its path. Cells outside
# every unit count for the top level.
set scene [sta::cmd_scene]
array set inclusive {}
foreach instance [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
  set inclusive([get_full_name $instance]) [lindex [sta::instance_power $instance $scene] 3]
}

set top_cells 0.0
foreach cell [get_cells -filter "is_hierarchical == 0" *] {
  set top_cells [expr {$top_cells + [lindex [sta::instance_power $cell $scene] 3]}]
}

array set own [array get inclusive]
set total $top_cells
foreach name [array names inclusive] {
  set slash [string last / $name]
  if {$slash < 0} {
    set total [expr {$total + $inclusive($name)}]
  } else {
    set parent [string range $name 0 [expr {$slash - 1}]]
    set own($parent) [expr {$own($parent) - $inclusive($name)}]
  }
}

array set unit_power {top 0.0}
set unit_power(top) $top_cells
foreach name [array names own] {
  set unit top
  foreach part [split $name {/.}] {
    if {[string match u_* $part]} {
      set unit $part
    }
  }
  if {![info exists unit_power($unit)]} {
    set unit_power($unit) 0.0
  }
  set unit_power($unit) [expr {$unit_power($unit) + $own($name)}]
}

# RAM MACROS
# The platform's RAM models charge the same energy at every clock edge,
# selected or not, so their power is also given apart.
set macros 0.0
foreach cell [get_cells -hierarchical -filter "is_memory == 1" *] {
  set macros [expr {$macros + [lindex [sta::instance_power $cell $scene] 3]}]
}

# UNIT DETAIL
# The top-level units named in POWER_DETAIL are split cell by cell into
# registers, clock gates, RAM macros and the rest.
set detail_lines {}
if {[info exists ::env(POWER_DETAIL)]} {
  foreach unit $::env(POWER_DETAIL) {
    array set share {registers 0.0 gates 0.0 macros 0.0 logic 0.0}
    current_instance $unit
    set unit_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
    current_instance
    foreach cell $unit_cells {
      set master [get_property $cell ref_name]
      if {[get_property $cell is_memory]} {
        set kind macros
      } elseif {[string match ICG* $master]} {
        set kind gates
      } elseif {[string match DFF* $master]} {
        set kind registers
      } else {
        set kind logic
      }
      set share($kind) [expr {$share($kind) + [lindex [sta::instance_power $cell $scene] 3]}]
    }
    lappend detail_lines [format "detail %-16s registers %.4f gates %.4f macros %.4f logic %.4f mW" \
        $unit [expr {$share(registers) * 1e3}] [expr {$share(gates) * 1e3}] \
        [expr {$share(macros) * 1e3}] [expr {$share(logic) * 1e3}]]
  }
}

# REPORT
set report [open $::env(POWER_REPORT) w]
puts $report [format "run %s total %.4f mW cells %.4f mW macros %.4f mW" $::env(POWER_RUN) \
    [expr {$total * 1e3}] [expr {($total - $macros) * 1e3}] [expr {$macros * 1e3}]]
foreach unit [lsort [array names unit_power]] {
  puts $report [format "unit %-16s %10.4f mW %6.1f%%" $unit [expr {$unit_power($unit) * 1e3}] \
      [expr {$total > 0 ? 100.0 * $unit_power($unit) / $total : 0.0}]]
}
foreach cell [get_cells -hierarchical -filter "is_memory == 1" *] {
  set power [sta::instance_power $cell $scene]
  puts $report [format "macro %s internal %.4f leakage %.4f total %.4f mW" [get_full_name $cell] \
      [expr {[lindex $power 0] * 1e3}] [expr {[lindex $power 2] * 1e3}] \
      [expr {[lindex $power 3] * 1e3}]]
}
foreach line $detail_lines {
  puts $report $line
}
close $report
report_power
exit 0
