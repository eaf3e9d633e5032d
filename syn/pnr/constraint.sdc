# times in picoseconds, the unit of the asap7 cell libraries
set clock_period 1667
set input_delay_max 400
set input_delay_min 50
set output_delay_max 400
set output_delay_min -30
set port_load 2.0

# At the top the clock tree delivers the clock to each unit so that its
# registers line up with their neighbours, so the port delays of a unit count
# from the clock as it arrives at the unit's own registers: they refer to the
# first register clock pin by name, which follows the tree at every corner.
# The assumed insertion delay of the unit (DMT_CLOCK_LATENCY, from
# syn/pnr/units.txt) is given as source latency rather than ideal network
# latency, because an ideal network latency reaches the registers but not the
# arrival at a reference pin, which left the ports that much early before the
# clock tree was built.
set clock_latency 0
if { [info exists ::env(DMT_CLOCK_LATENCY)] && $::env(DMT_CLOCK_LATENCY) ne "" } {
  set clock_latency $::env(DMT_CLOCK_LATENCY)
}

set clock_ports [get_ports -quiet clk]
set data_inputs [all_inputs]
if { [llength $clock_ports] > 0 } {
  set data_inputs [delete_from_list $data_inputs $clock_ports]
}
set data_outputs [all_outputs]

# clock and reference point
set reference_pin {}
if { [llength $clock_ports] > 0 } {
  create_clock -name clk -period $clock_period $clock_ports
  set_clock_latency -source $clock_latency [get_clocks clk]
  set clock_pin_names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pin_names [get_full_name $pin]
  }
  if { [llength $clock_pin_names] > 0 } {
    set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]
  }
} else {
  # a unit without a clock port, on a virtual clock
  create_clock -name clk -period $clock_period
  set_clock_latency -source $clock_latency [get_clocks clk]
}

# port budgets
# A unit's rst_n is the output of the top-level reset synchronizer, so it is
# timed like any other input.
if { [llength $reference_pin] > 0 } {
  set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
  set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
  set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin $data_outputs
  set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin $data_outputs
} else {
  set_input_delay -max $input_delay_max -clock clk $data_inputs
  set_input_delay -min $input_delay_min -clock clk $data_inputs
  set_output_delay -max $output_delay_max -clock clk $data_outputs
  set_output_delay -min $output_delay_min -clock clk $data_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs
