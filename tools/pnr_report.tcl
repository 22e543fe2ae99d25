# Hook after the flow's final report. It writes the figures that
# check_pnr.py judges, one name and value a line.

# SLACK PER CORNER
set summary [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $summary [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# BOUNDED INPUTS
# Each port of BOUNDED_INPUTS has a maximum delay to its first flop. Its
# slack and endpoint at each corner, or none where no path is timed.
set bounded_inputs {}
if {[info exists ::env(BOUNDED_INPUTS)]} {
  set bounded_inputs $::env(BOUNDED_INPUTS)
}
foreach port $bounded_inputs {
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -from [get_ports $port] -path_delay max -corner $corner]
    if {[llength $paths] == 0} {
      puts $summary "bounded_slack $port $corner none"
      continue
    }
    set path [lindex $paths 0]
    puts $summary [format "bounded_slack %s %s %.2f %s" $port $corner [get_property $path slack] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -from [get_ports $port] -path_delay max -corner $corner -format full_clock_expanded \
      > $::env(REPORTS_DIR)/6_bounded_${port}_$corner.rpt
  }
}

# HOLD BUFFERS
# Repair names every hold buffer it inserts hold followed by a number. Those
# that later steps kept are counted.
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $summary "hold_buffers $hold_buffers"

# WIRING AND RULES
# The router's own count is in 5_route_drc.rpt. The finished layout, with
# fill, is checked again here.
puts $summary "wiring_faults [check_wiring]"
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
close $summary

# FAILING PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -slack_max 0 -group_path_count 200 \
    -endpoint_path_count 1 -format summary > $::env(REPORTS_DIR)/6_failing_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -slack_max 0 -group_path_count 200 \
    -endpoint_path_count 1 -format summary > $::env(REPORTS_DIR)/6_failing_hold_$corner.rpt
}
report_failing_paths -format tsv -file $::env(REPORTS_DIR)/6_failing_registers.tsv

# MACROS
# One line a macro: name, master, orientation, placement status and box in um.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros [open $::env(REPORTS_DIR)/6_macros.rpt w]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set box [$inst getBBox]
  puts $macros [format "%s %s %s %s %.3f %.3f %.3f %.3f" [$inst getName] [$master getName] \
    [$inst getOrient] [$inst getPlacementStatus] [expr {[$box xMin] / double($dbu)}] \
    [expr {[$box yMin] / double($dbu)}] [expr {[$box xMax] / double($dbu)}] \
    [expr {[$box yMax] / double($dbu)}]]
}
close $macros
