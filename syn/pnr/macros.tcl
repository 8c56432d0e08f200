# RAM macros stand in columns from the left core edge, mirrored so that their pins face the core.
# A full column starts a new one further in, with a channel for the pins of the column before it.
# Both macro kinds have their signal pins on one edge, 24 nm wide and 24 nm from the macro's own M4
# power straps, so the router reaches them only where that edge meets the tracks in one way. A
# column along the right edge, turned the other way, and columns that place_macro had moved onto its
# own grid left hundreds of spacing faults at those pins. So the pins of a column stand in one line,
# at a whole multiple of 0.576 um (the common pitch of M3 to M7) from the pin line of the first
# column of the slow path, which routed clean, and the macros are placed there exactly.

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {round(30.0 * $micron)}]
set gap [expr {round(4.0 * $micron)}]
set track [expr {round(0.048 * $micron)}]
set pin_pitch [expr {round(0.576 * $micron)}]
set pin_phase [expr {round(9.386 * $micron) % $pin_pitch}]

proc round_up {value step} {
  return [expr {(($value + $step - 1) / $step) * $step}]
}

# First pin line at or right of x
proc pin_line {x pitch phase} {
  return [expr {[round_up [expr {$x - $phase}] $pitch] + $phase}]
}

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}
set macros [lsort -index 0 $macros]

# Columns, filled bottom up in name order
set columns {}
set column {}
set height [round_up [$core yMin] $track]
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  if {[llength $column] && $height + [$master getHeight] > [$core yMax]} {
    lappend columns $column
    set column {}
    set height [round_up [$core yMin] $track]
  }
  lappend column [list {*}$entry $height]
  set height [round_up [expr {$height + [$master getHeight] + $gap}] $track]
}
if {[llength $column]} {
  lappend columns $column
}

# Each column's pin line past the widest macro of the column and the channel before it
set left [$core xMin]
foreach column $columns {
  set width 0
  foreach entry $column {
    set width [expr {max($width, [[[lindex $entry 1] getMaster] getWidth])}]
  }
  set pins [pin_line [expr {$left + $width}] $pin_pitch $pin_phase]
  foreach entry $column {
    lassign $entry name inst y
    set x [expr {$pins - [[$inst getMaster] getWidth]}]
    place_macro -macro_name $name -location [list [expr {double($x) / $micron}] [expr {double($y) / $micron}]] \
      -orientation MY -exact
  }
  set left [expr {$pins + $channel}]
}
