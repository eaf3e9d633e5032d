# timing modes per corner for the repair of setup and hold
# Read as one mode, the constraints time every corner with one latency of the
# unit clock, so at WC the hold budget of an input is too early and that of an
# output too late by the difference of the two latencies. Each corner gets a
# mode of its own instead, read from the same constraints with that corner's
# latency and the nominal hold budgets. The mode that the flow loaded is
# emptied first, because the scenes of its corners cannot be removed and would
# otherwise be timed beside the new ones.
proc dmt_corner_modes { propagated } {
  set_mode dmt_loaded
  foreach corner $::env(CORNERS) {
    set mode dmt_[string tolower $corner]
    set ::env(DMT_TIMING_CORNER) $corner
    read_sdc -mode $mode $::env(DMT_SDC_FILE)
    unset ::env(DMT_TIMING_CORNER)
    # read_sdc -mode returns to the mode of commands, so the new mode is
    # selected before its clock is looked up
    set_mode $mode
    set clocks [get_clocks -quiet clk]
    if { $propagated && [llength $clocks] > 0 } {
      set_propagated_clock $clocks
    }
    define_scene $corner -mode $mode -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode dmt_[string tolower [lindex $::env(CORNERS) 0]]
}
