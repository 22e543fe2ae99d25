# ARGUMENTS
# Top, output folder, SDC and file list, then name=value words. Liberty files
# come in the order given, which must end with the macros.
lassign $argv top out_dir sdc file_list
set libs {}
set params {}
set dont_use {}
set threads 1
set clock_gate {}
set keep_all 0
set bounded_ports {}
foreach word [lrange $argv 4 end] {
  regexp {^([a-z_]+)=(.*)$} $word -> key value
  switch -- $key {
    lib { lappend libs $value }
    param { lappend params $value }
    dont_use { lappend dont_use $value }
    threads { set threads $value }
    clock_gate { set clock_gate $value }
    keep { set keep_all [expr {$value eq "all"}] }
    bounded { lappend bounded_ports $value }
    default { error "unknown word $word" }
  }
}
file mkdir $out_dir

# SOURCES
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lappend sources $line
}
close $list_file

# LIBRARIES
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use
set_thread_count $threads

# DESIGN
set read_args [list -top $top -include rtl]
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources

# HIERARCHY
# The power build keeps every module, so that the power of each unit can be
# read off its instances.
if {$keep_all} {
  set_keep_hierarchy -all
}

# RULES
set_design_rules -no_loops -same_polarity
set_reset_inputs i_rst_n
read_sdc $sdc

# CLOCK GATING
# Every register bank that loads on an enable gets a library clock gate in
# place of its hold multiplexer. Sets under four bits keep the multiplexer.
# The channel FIFO gets none, because the RTL puts one gate in front of all
# its registers.
if {$clock_gate ne ""} {
  set_clock_gating -cells $clock_gate -min_bits 4 -except {*u_fifo*}
}

# BUILD
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/area.rpt
report_design_area >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt

# BOUNDED INPUTS
# Ports whose route carries a maximum delay of the SDC, one endpoint a line.
foreach port $bounded_ports {
  set report [open $out_dir/results.rpt a]
  puts $report "\nbounded input $port"
  close $report
  report_checks -from [get_ports $port] -format end >> $out_dir/results.rpt
}

# GATED REGISTERS
# The register record names the clock gate in front of each kept bit. Bits
# are counted per unit, the innermost instance named u_* on their path.
write_register_record $out_dir/registers.rec
set gated_total 0
set bits_total 0
array set unit_bits {}
array set unit_gated {}
set record [open $out_dir/registers.rec]
foreach line [split [read $record] \n] {
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  set fields [split $line \t]
  if {[lindex $fields 1] ni {kept copied moved made}} {
    continue
  }
  set unit top
  foreach part [split [lindex $fields 0] {/.}] {
    if {[string match u_* $part]} {
      set unit $part
    }
  }
  if {![info exists unit_bits($unit)]} {
    set unit_bits($unit) 0
    set unit_gated($unit) 0
  }
  incr unit_bits($unit)
  incr bits_total
  if {[string match "*behind the clock gate*" [lindex $fields 5]]} {
    incr unit_gated($unit)
    incr gated_total
  }
}
close $record

set report [open $out_dir/results.rpt a]
puts $report ""
puts $report [format "%-20s %10s %10s %7s" unit registers gated share]
foreach unit [lsort [array names unit_bits]] {
  puts $report [format "%-20s %10d %10d %6.1f%%" $unit $unit_bits($unit) $unit_gated($unit) \
      [expr {100.0 * $unit_gated($unit) / $unit_bits($unit)}]]
}
puts $report [format "%-20s %10d %10d %6.1f%%" all $bits_total $gated_total \
    [expr {$bits_total > 0 ? 100.0 * $gated_total / $bits_total : 0.0}]]
close $report
