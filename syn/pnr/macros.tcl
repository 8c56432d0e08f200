# RAM macros stand in columns from the left core edge, mirrored so that their pins face the core.
# A full column starts a new one further in, with a channel for the pins of the column before it.
# A column along the right edge, turned the other way, left the router with spacing faults between
# its pin vias and the macro's own M4 power straps, so every column stands on the left. Columns are
# asked for at whole M3 and M5 pitches (0.144 um) from the first and macros on the M4 track grid in
# height, and place_macro may still move them a little onto its own grid.

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {30.0 * $micron}]
set gap [expr {4.0 * $micron}]
set track [expr {round(0.048 * $micron)}]
set column_pitch [expr {round(0.144 * $micron)}]

proc round_up {value step} {
  return [expr {(($value + $step - 1) / $step) * $step}]
}

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}
set macros [lsort -index 0 $macros]

# Column x offset from the core edge, its width and the height used
set column 0
set width 0
set height [round_up [$core yMin] $track]

foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set macro_width [$master getWidth]
  set macro_height [$master getHeight]
  if {$width > 0 && $height + $macro_height > [$core yMax]} {
    set column [round_up [expr {$column + $width + $channel}] $column_pitch]
    set height [round_up [$core yMin] $track]
    set width 0
  }
  set x [expr {[$core xMin] + $column}]
  place_macro -macro_name $name -location [list [expr {double($x) / $micron}] [expr {double($height) / $micron}]] \
    -orientation MY
  set height [round_up [expr {$height + $macro_height + $gap}] $track]
  set width [expr {max($width, $macro_width)}]
}
