set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# exact timing per corner
# The constraints that the flow wrote after global routing are those of the
# WC mode of corner_modes.tcl, and one mode keeps one latency for all corners.
# Here each corner is timed with its own latency and the nominal hold budgets,
# and the WC figures are put back afterwards. The nominal hold budgets are
# taken from the source file and the latencies from the unit's row.
set source_file [open $::env(DMT_SDC_FILE) r]
foreach line [split [read $source_file] "\n"] {
  regexp {^set (input_delay_min|output_delay_min) (-?[0-9.]+)\s*$} $line -> name value
  if { [info exists name] } {
    set $name $value
    unset name
  }
}
close $source_file
foreach name {input_delay_min output_delay_min} {
  if { ![info exists $name] } {
    error "signoff: no line 'set $name' in $::env(DMT_SDC_FILE)"
  }
}
# a unit input may not assume a later change than a unit output guarantees
if { $input_delay_min > -$output_delay_min } {
  error "signoff: input_delay_min $input_delay_min exceeds the hold of outputs, [expr { -$output_delay_min }]"
}
set latency_wc $::env(DMT_CLOCK_LATENCY_WC)

set clock_ports [get_ports -quiet clk]
set data_inputs [all_inputs]
if { [llength $clock_ports] > 0 } {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set data_outputs [all_outputs]

proc time_unit_clock { latency inputs input_min outputs output_min } {
  set_clock_latency -source $latency [get_clocks clk_unit]
  set_input_delay -min $input_min -clock clk_unit $inputs
  set_output_delay -min $output_min -clock clk_unit $outputs
}

set port_report $::env(REPORTS_DIR)/6_port_paths.rpt
file delete $port_report
foreach corner $::env(CORNERS) {
  time_unit_clock $::env(DMT_CLOCK_LATENCY_$corner) $data_inputs $input_delay_min \
    $data_outputs $output_delay_min
  puts $signoff_file [format "setup_slack %s %.2f" $corner [sta::worst_slack -max -corner $corner]]
  puts $signoff_file [format "hold_slack %s %.2f" $corner [sta::worst_slack -min -corner $corner]]
  foreach delay {max min} {
    report_checks -from $data_inputs -path_delay $delay -corner $corner -format full_clock_expanded \
      >> $port_report
    report_checks -to $data_outputs -path_delay $delay -corner $corner -format full_clock_expanded \
      >> $port_report
  }
  report_checks -path_delay max -corner $corner -group_path_count 1 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
time_unit_clock $latency_wc $data_inputs $input_delay_min $data_outputs $output_delay_min

# clock insertion delay per corner
# The rising-edge latency of the report less any source latency of clk, which
# is the tree alone from the clock port to the register clock pins.
proc clock_latency_range { corner } {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -corner $corner -digits 2
  set text [sta::redirect_string_end]
  set rising 0
  set source {}
  foreach line [split $text "\n"] {
    if { [string match "rise -> rise*" [string trim $line]] } {
      set rising 1
    } elseif { $rising && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+source latency\s*$} $line -> early late] } {
      set source [list $early $late]
    } elseif { $rising && [llength $source] == 2
               && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> earliest latest] } {
      return [list [expr { $earliest - [lindex $source 0] }] [expr { $latest - [lindex $source 1] }]]
    }
  }
  return {}
}

if { [llength [get_ports -quiet clk]] > 0 } {
  foreach corner $::env(CORNERS) {
    set range [clock_latency_range $corner]
    if { [llength $range] == 2 } {
      puts $signoff_file [format "clock_latency %s %.2f %.2f" $corner {*}$range]
    }
  }
} else {
  puts $signoff_file "clock_port none"
}

# routed and unrouted signal nets
set routed_nets 0
set unrouted_nets {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    lappend unrouted_nets [$net getName]
  } else {
    incr routed_nets
  }
}
puts $signoff_file "routed_nets $routed_nets"
puts $signoff_file "unrouted_nets [llength $unrouted_nets]"
foreach name [lrange $unrouted_nets 0 19] {
  puts $signoff_file "unrouted_net $name"
}

# size
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { ![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]] } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set die [$block getDieArea]
puts $signoff_file "cells $cells"
puts $signoff_file [format "cell_area_um2 %.1f" $cell_area]
puts $signoff_file "macros $macros"
puts $signoff_file [format "macro_area_um2 %.1f" $macro_area]
puts $signoff_file [format "die_area_um2 %.1f" \
  [expr { double([$die dx]) * [$die dy] / $dbu / $dbu }]]

puts $signoff_file "end"
close $signoff_file
