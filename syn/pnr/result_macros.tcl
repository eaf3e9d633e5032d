# two rows of result memory macros, the upper row mirrored so that the pins
# of both rows face the channel between them, which holds the lookup index
# logic and the address fan-out
set macro_names {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macro_names [$inst getName]
  }
}
set macro_names [lsort -dictionary $macro_names]

set macro_pitch 24.33
set macro_height 166.6
set channel 60.0
set origin_x 20.0
set origin_y 20.0
set per_row [expr { ([llength $macro_names] + 1) / 2 }]

set index 0
foreach name $macro_names {
  set row [expr { $index / $per_row }]
  set column [expr { $index % $per_row }]
  set x [expr { $origin_x + $column * $macro_pitch }]
  if { $row == 0 } {
    place_macro -macro_name $name -location [list $x $origin_y] -orientation R0
  } else {
    set y [expr { $origin_y + $macro_height + $channel }]
    place_macro -macro_name $name -location [list $x $y] -orientation MX
  }
  incr index
}
