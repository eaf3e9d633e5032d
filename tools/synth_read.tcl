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
