# tools/flow.mk passes the settings as SYNTH_* variables of the environment

source [file join [file dirname [info script]] synth_read.tcl]

# instances, which synthesize hides from later queries
set instances {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    lappend instances [list [get_full_name $cell] [get_property $cell ref_name]]
  }
}

synthesize
report_results
stat > $out_dir/$top.stat
report_estimate -path_count 4 > $out_dir/$top.estimate
report_checks -path_count 20 > $out_dir/$top.paths
write_netlist $out_dir/$top.v

# every endpoint with its slack, after the instances that own them; one report
# of the whole is many times faster than one report for each instance
set report [open $out_dir/$top.instances w]
puts $report "top $top"
foreach instance $instances {
  lassign $instance name module
  puts $report "instance $name $module"
}
close $report
report_checks -format end -path_count 100000000 >> $out_dir/$top.instances
