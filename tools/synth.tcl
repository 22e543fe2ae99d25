# ARGUMENTS
# Top, output folder, SDC and file list, then name=value words. Liberty files
# come in the order given, which must end with the macros.
lassign $argv top out_dir sdc file_list
set libs {}
set params {}
set dont_use {}
set threads 1
foreach word [lrange $argv 4 end] {
  regexp {^([a-z_]+)=(.*)$} $word -> key value
  switch -- $key {
    lib { lappend libs $value }
    param { lappend params $value }
    dont_use { lappend dont_use $value }
    threads { set threads $value }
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
set_design_rules -no_loops -same_polarity
set_reset_inputs i_rst_n
read_sdc $sdc

# BUILD
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/area.rpt
report_design_area >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
