# tools/flow.mk passes the settings as SYNTH_* variables of the environment

set top $env(SYNTH_TOP)
set out_dir $env(SYNTH_OUT_DIR)

foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)

# file list: one source a line, // comments
set sources {}
set list_file [open $env(SYNTH_FILELIST)]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file
set parameters {}
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach parameter $env(SYNTH_PARAMETERS) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $top {*}$parameters {*}$sources

# every level stays in the netlist, so that cells can be counted by instance;
# -across builds the logic as if flat and only then groups the cells, since
# levels kept by name were built apart and timed worse than the flat design
set_keep_hierarchy -all -across

set_reset_inputs $env(SYNTH_RESET)
set_design_rules -same_polarity
set_thread_count $env(SYNTH_THREADS)
read_sdc $env(SYNTH_SDC)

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
