# rows of memory macros in pairs, the upper row of each pair mirrored so that
# the pins of both rows face the channel between them, which holds the logic
# next to the macro pins (DMT_MACRO_ROWS rows, an even number)
# The pairs stand in DMT_MACRO_PAIR_COLUMNS columns side by side, one by
# default, from DMT_MACRO_ORIGIN_Y up (20 um by default). The macros fill the
# rows in the order of their names, or with DMT_MACRO_ORDER row_column_lane in
# the order of memory row, column and lane, so that the lanes of one column
# stand side by side and the two rows of a memory face each other.
set macro_names {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macro_names [$inst getName]
  }
}

# a setting from the environment, or its default when unset or empty
proc macro_setting { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } {
    return $::env($name)
  }
  return $default
}

set order [macro_setting DMT_MACRO_ORDER name]
set keyed {}
foreach name $macro_names {
  set key $name
  switch $order {
    name {}
    row_column_lane {
      regsub {g_lane\[([0-9]+)\]\.g_column\[([0-9]+)\]\.g_row\[([0-9]+)\]} $name \
        {g_row[\3].g_column[\2].g_lane[\1]} key
    }
    default {
      error "macro_rows: unknown DMT_MACRO_ORDER $order"
    }
  }
  lappend keyed [list $key $name]
}
set macro_names {}
foreach entry [lsort -dictionary -index 0 $keyed] {
  lappend macro_names [lindex $entry 1]
}

set macro_pitch 24.33
set macro_height 166.6
set channel 60.0
set pair_gap 20.0
set column_gap 40.0
set origin_x 20.0
set origin_y [macro_setting DMT_MACRO_ORIGIN_Y 20.0]
set rows $::env(DMT_MACRO_ROWS)
set pair_columns [macro_setting DMT_MACRO_PAIR_COLUMNS 1]
set per_row [expr { ([llength $macro_names] + $rows - 1) / $rows }]
set pairs_per_column [expr { ($rows / 2 + $pair_columns - 1) / $pair_columns }]
set pair_height [expr { 2 * $macro_height + $channel + $pair_gap }]
set column_width [expr { $per_row * $macro_pitch + $column_gap }]

set index 0
foreach name $macro_names {
  set row [expr { $index / $per_row }]
  set column [expr { $index % $per_row }]
  set pair [expr { $row / 2 }]
  set x [expr { $origin_x + ($pair / $pairs_per_column) * $column_width + $column * $macro_pitch }]
  set y [expr { $origin_y + ($pair % $pairs_per_column) * $pair_height }]
  if { $row % 2 == 0 } {
    place_macro -macro_name $name -location [list $x $y] -orientation R0
  } else {
    set y [expr { $y + $macro_height + $channel }]
    place_macro -macro_name $name -location [list $x $y] -orientation MX
  }
  incr index
}
