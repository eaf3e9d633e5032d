# rows of memory macros in pairs, the upper row of each pair mirrored so that
# the pins of both rows face the channel between them, which holds the logic
# next to the macro pins (DMT_MACRO_ROWS rows, an even number)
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
set pair_gap 20.0
set origin_x 20.0
set origin_y 20.0
set rows $::env(DMT_MACRO_ROWS)
set per_row [expr { ([llength $macro_names] + $rows - 1) / $rows }]
set pair_height [expr { 2 * $macro_height + $channel + $pair_gap }]

set index 0
foreach name $macro_names {
  set row [expr { $index / $per_row }]
  set column [expr { $index % $per_row }]
  set x [expr { $origin_x + $column * $macro_pitch }]
  set y [expr { $origin_y + ($row / 2) * $pair_height }]
  if { $row % 2 == 0 } {
    place_macro -macro_name $name -location [list $x $y] -orientation R0
  } else {
    set y [expr { $y + $macro_height + $channel }]
    place_macro -macro_name $name -location [list $x $y] -orientation MX
  }
  incr index
}
