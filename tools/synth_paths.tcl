# tools/flow.mk passes the settings as SYNTH_* variables of the environment

# the settings of tools/synth.tcl, so the paths are those of make synth-unit
source [file join [file dirname [info script]] synth_read.tcl]

synthesize
report_results

# names separated by commas, a bus name for all its bits and name[index] for one
proc port_list {names} {
  set ports {}
  foreach name [split $names ,] {
    set found [get_ports -quiet [string map {\[ \\[ \] \\]} $name]]
    if {[llength $found] == 0} {
      set found [get_ports -quiet "$name\[*\]"]
    }
    if {[llength $found] == 0} {
      error "no port $name in $::top"
    }
    lappend ports {*}$found
  }
  return $ports
}

# worst endpoint from a port that is not a port itself, macro pins included
proc worst_register_end {from_ports} {
  set end_file $::out_dir/ends.tmp
  report_checks -from $from_ports -format end -path_count 100000000 > $end_file
  set channel [open $end_file]
  set ends [read $channel]
  close $channel
  file delete $end_file
  set worst {}
  set worst_slack {}
  foreach line [split $ends "\n"] {
    if {[string trim $line] eq "" || $line eq "no path is found"} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack ([-0-9.]+)} $line -> end slack]} {
      error "endpoint line not read: $line"
    }
    if {[string first / $end] < 0} {
      continue
    }
    if {$worst_slack eq "" || $slack < $worst_slack} {
      set worst $end
      set worst_slack $slack
    }
  }
  return $worst
}

set period [get_property [get_clocks clk] period]
set report_file $out_dir/$top.path_reports
set share_file $out_dir/$top.path_shares
file delete $report_file
set shares [open $share_file w]
puts $shares "# from  to  startpoint  endpoint  share_ps  slack_ps"

# each word is FROM:TO with port names, and an empty side stands for the
# registers of the unit
foreach query $env(SYNTH_PATHS) {
  if {![regexp {^([^:]*):([^:]*)$} $query -> from to] || ($from eq "" && $to eq "")} {
    error "path $query is not FROM:TO"
  }
  set options {}
  if {$from ne ""} {
    lappend options -from [port_list $from]
  } else {
    lappend options -from [all_registers -clock_pins]
  }
  if {$to ne ""} {
    lappend options -to [port_list $to]
  } else {
    set end [worst_register_end [port_list $from]]
    if {$end eq ""} {
      puts $shares "$from  registers  -  -  no_path  -"
      continue
    }
    lappend options -to [get_pins $end]
  }

  set path_file $out_dir/path.tmp
  report_checks {*}$options > $path_file
  set channel [open $path_file]
  set text [read $channel]
  close $channel
  file delete $path_file
  set report [open $report_file a]
  puts $report "# path $query\n$text"
  close $report

  # share: from the input delay, or the clock edge, to the endpoint, setup included
  if {![regexp {Startpoint ([^,[:space:]]+)} $text -> start]} {
    puts $shares "[expr {$from eq {} ? {registers} : $from}]  [expr {$to eq {} ? {registers} : $to}]  -  -  no_path  -"
    continue
  }
  set input_delay 0.0
  regexp {(\S+)\s+input delay and latency} $text -> input_delay
  if {![regexp {(\S+)\s+arrival at (\S+)( \(port\))?} $text -> arrival end port_mark] ||
      ![regexp -line {^\s*(\S+)\s+required$} $text -> required] ||
      ![regexp -line {^\s*(\S+)\s+slack \(} $text -> slack]} {
    error "path $query: report without arrival, required time or slack"
  }
  set share [expr {$arrival - $input_delay}]
  if {$port_mark eq ""} {
    set share [expr {$share + $period - $required}]
  }
  puts $shares [format "%s  %s  %s  %s  %.0f  %.1f" \
    [expr {$from eq {} ? {registers} : $from}] [expr {$to eq {} ? {registers} : $to}] \
    $start $end $share $slack]
}
close $shares
