# times in picoseconds, the unit of the asap7 cell libraries
set clock_period 1667
set input_delay_max 400
set output_delay_max 400
# An output holds its value for 30 ps after the edge, and an input assumes no
# more than that, so the hold checks of a driving and a receiving unit chain
# with no wire delay counted between them.
set input_delay_min 30
set output_delay_min -30
set port_load 2.0

# unit clock model
# At the top the clock tree delivers the clock to each unit so that its
# registers line up with those of its neighbours, which launch and capture the
# unit's port signals. The ports are therefore timed against a virtual clock,
# clk_unit, whose latency is the insertion delay assumed for the unit
# (DMT_CLOCK_LATENCY_WC and _BC, from syn/pnr/units.txt), while clk is
# propagated from the clock port through the unit's own tree.
set latency_wc 0
set latency_bc 0
if { [info exists ::env(DMT_CLOCK_LATENCY_WC)] && $::env(DMT_CLOCK_LATENCY_WC) ne "" } {
  set latency_wc $::env(DMT_CLOCK_LATENCY_WC)
}
if { [info exists ::env(DMT_CLOCK_LATENCY_BC)] && $::env(DMT_CLOCK_LATENCY_BC) ne "" } {
  set latency_bc $::env(DMT_CLOCK_LATENCY_BC)
}

# One mode of the timer keeps one latency per clock for every corner, and
# reads -min and -max of a latency as early and late rather than as hold and
# setup. Read as one mode, the virtual clock therefore carries the WC figure
# and the hold budgets are moved by the difference to the BC figure. The
# steps that repair hold read the constraints once per corner instead
# (corner_modes.tcl), each with that corner's latency and the nominal hold
# budgets, selected by DMT_TIMING_CORNER. The sign-off report times each
# corner again with its own figure (signoff.tcl).
set latency $latency_wc
set hold_shift [expr { $latency_bc - $latency_wc }]
if { [info exists ::env(DMT_TIMING_CORNER)] && $::env(DMT_TIMING_CORNER) ne "" } {
  set latency [expr { $::env(DMT_TIMING_CORNER) eq "BC" ? $latency_bc : $latency_wc }]
  set hold_shift 0
}

set clock_ports [get_ports -quiet clk]
set data_inputs [all_inputs]
if { [llength $clock_ports] > 0 } {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set data_outputs [all_outputs]

# clocks
# The ideal latency of clk places its registers where the tree will put them
# until the tree is built, and is replaced by the tree once clocks propagate.
if { [llength $clock_ports] > 0 } {
  create_clock -name clk -period $clock_period $clock_ports
  set_clock_latency $latency [get_clocks clk]
}
create_clock -name clk_unit -period $clock_period
set_clock_latency -source $latency [get_clocks clk_unit]

# port budgets
# A unit's rst_n is the output of the top-level reset synchronizer, so it is
# timed like any other input.
set_input_delay -max $input_delay_max -clock clk_unit $data_inputs
set_input_delay -min [expr { $input_delay_min + $hold_shift }] -clock clk_unit $data_inputs
set_output_delay -max $output_delay_max -clock clk_unit $data_outputs
set_output_delay -min [expr { $output_delay_min - $hold_shift }] -clock clk_unit $data_outputs

# Ports on a path that crosses units without a register take the budget of
# syn/pnr/ports.txt instead, as "direction:port:delay" words in
# DMT_PORT_BUDGETS.
if { [info exists ::env(DMT_PORT_BUDGETS)] } {
  foreach budget [split [string trim $::env(DMT_PORT_BUDGETS)]] {
    if { $budget eq "" } {
      continue
    }
    lassign [split $budget ":"] direction port delay
    if { $direction eq "input" } {
      set_input_delay -max $delay -clock clk_unit [get_ports $port]
    } else {
      set_output_delay -max $delay -clock clk_unit [get_ports $port]
    }
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs
