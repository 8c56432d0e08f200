# Arrival and required times at the unit ports of a synthesized block, for budgets.py
#
# Environment: BUDGET_NETLIST (the block's netlist with the units kept as modules), BUDGET_TOP,
# BUDGET_SDC, BUDGET_UNITS (the unit list), BUDGET_LIBS (Liberty files) and BUDGET_OUT.
# Times are in the library unit (ps for ASAP7). The clock is ideal and wires have no delay.

foreach library $::env(BUDGET_LIBS) {
  read_liberty $library
}
read_verilog $::env(BUDGET_NETLIST)
link_design $::env(BUDGET_TOP)

# Port delays and clock uncertainty of the constraints are recorded as they are set, so the block's
# own figures can be given to the unit ports that are block ports
array set port_delay {}
array set uncertainty {}

proc delay_values {args} {
  set values {}
  set flags {}
  for {set i 0} {$i < [llength $args] - 1} {incr i} {
    set word [lindex $args $i]
    switch -- $word {
      -max - -min { lappend flags [string range $word 1 end] }
      -clock - -reference_pin { incr i }
      default {
        if {[string is double -strict $word]} {
          set value $word
        }
      }
    }
  }
  if {![llength $flags]} {
    set flags {max min}
  }
  foreach flag $flags {
    lappend values $flag $value
  }
  return $values
}

proc record_delay {kind args} {
  set objects [lindex $args end]
  foreach port $objects {
    foreach {flag value} [delay_values {*}$args] {
      set ::port_delay([get_full_name $port],$kind,$flag) $value
    }
  }
}

rename set_input_delay sdc_set_input_delay
rename set_output_delay sdc_set_output_delay
rename set_clock_uncertainty sdc_set_clock_uncertainty
proc set_input_delay {args} {
  record_delay input {*}$args
  uplevel 1 [list sdc_set_input_delay {*}$args]
}
proc set_output_delay {args} {
  record_delay output {*}$args
  uplevel 1 [list sdc_set_output_delay {*}$args]
}
proc set_clock_uncertainty {args} {
  set value [lindex $args end-1]
  if {"-setup" in $args || "-hold" ni $args} {
    set ::uncertainty(setup) $value
  }
  if {"-hold" in $args || "-setup" ni $args} {
    set ::uncertainty(hold) $value
  }
  uplevel 1 [list sdc_set_clock_uncertainty {*}$args]
}

read_sdc $::env(BUDGET_SDC)

# Units by module name, variants of one module (m$1, m__hash for other parameters) included, or by instance where a unit row
# names one (instance=PATH)
set units {}
array set module_of {}
array set instance_of {}
set handle [open $::env(BUDGET_UNITS)]
foreach line [split [read $handle] "\n"] {
  regsub {#.*} $line {} line
  set words [regexp -all -inline {\S+} $line]
  if {![llength $words]} {
    continue
  }
  set unit [lindex $words 0]
  lappend units $unit
  set module_of($unit) $unit
  foreach word [lrange $words 1 end] {
    if {[string match module=* $word]} {
      set module_of($unit) [string range $word 7 end]
    } elseif {[string match instance=* $word]} {
      set instance_of($unit) [string range $word 9 end]
    }
  }
}
close $handle

array set unit_of {}
foreach cell [get_cells *] {
  regsub {\$.*} [get_property $cell ref_name] {} module
  regsub {__[0-9a-f]{8}$} $module {} module
  set path [get_full_name $cell]
  foreach unit $units {
    if {$module_of($unit) ne $module} {
      continue
    }
    if {[info exists instance_of($unit)]} {
      # Generate blocks may come out as escaped names, so the brackets are compared as written
      regsub -all {\\} $path {} plain
      if {$plain ne $instance_of($unit)} {
        continue
      }
    }
    set unit_of($path) $unit
  }
}
foreach unit $units {
  set found 0
  foreach {path named} [array get unit_of] {
    if {$named eq $unit} {
      incr found
    }
  }
  if {$found != 1} {
    error "unit $unit has $found instances in the netlist"
  }
}

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Latest arrival at a driver pin, {} if untimed
proc pin_arrival {pin} {
  set latest {}
  foreach edge {rise fall} {
    set value [get_property $pin arrival_max_$edge]
    if {[finite $value] && ($latest eq {} || $value > $latest)} {
      set latest $value
    }
  }
  return $latest
}

# Earliest required time at a load pin, {} if untimed
proc pin_required {pin} {
  set earliest {}
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {[finite $arrival] && [finite $slack]} {
      set value [expr {$arrival + $slack}]
      if {$earliest eq {} || $value < $earliest} {
        set earliest $value
      }
    }
  }
  return $earliest
}

# Leaf pins of a net inside a unit, by role
proc leaf_pins {net role} {
  set pins {}
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf] && [$pin is_$role]} {
      lappend pins $pin
    }
  }
  $iterator finish
  return $pins
}

proc later {a b} {
  if {$a eq {}} {
    return $b
  }
  if {$b eq {}} {
    return $a
  }
  return [expr {max($a, $b)}]
}

proc earlier {a b} {
  if {$a eq {}} {
    return $b
  }
  if {$b eq {}} {
    return $a
  }
  return [expr {min($a, $b)}]
}

foreach kind {setup hold} {
  if {![info exists uncertainty($kind)]} {
    set uncertainty($kind) 0
  }
}

# A unit laid out alone buffers its ports, its port delays count from the extreme leaves of its own
# clock tree, and the wire between two units is unknown. Each net between units is therefore given
# the delay of a crossing from its driver to every load in another unit, which the synthesized
# engine does not have, and budgets.py puts the boundary in the middle of it. So a unit gets half a
# crossing at each of its ports on top of its share of the room, which a path from an input straight
# to an output needs most.
set crossing_delay 100

proc crossing_pins {net} {
  set drivers {}
  set loads {}
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf]} {
      if {[$pin is_driver]} {
        lappend drivers $pin
      } elseif {[$pin is_load]} {
        lappend loads $pin
      }
      continue
    }
    set name [get_full_name $pin]
    if {![info exists ::unit_of([file dirname $name])]} {
      continue
    }
    set inside [get_nets -quiet $name]
    if {$inside eq {}} {
      continue
    }
    if {[get_property $pin direction] eq "output"} {
      lappend drivers {*}[leaf_pins $inside driver]
    } else {
      lappend loads {*}[leaf_pins $inside load]
    }
  }
  $iterator finish
  return [list $drivers $loads]
}

array set crossed {}
set crossings 0
foreach path [array names unit_of] {
  foreach unit_pin [get_pins -of_objects [get_cells $path]] {
    if {[$unit_pin port_name] in {clk rst_n}} {
      continue
    }
    set net [get_nets -quiet -of_objects $unit_pin]
    if {$net eq {} || [info exists crossed([get_full_name $net])]} {
      continue
    }
    set crossed([get_full_name $net]) 1
    lassign [crossing_pins $net] drivers loads
    foreach driver $drivers {
      foreach load $loads {
        set_assigned_delay -net -max -from $driver -to $load $crossing_delay
        incr crossings
      }
    }
  }
}
puts "crossing delay $crossing_delay on $crossings arcs"

# Pin queries need the arrival and required times found first
report_worst_slack -max
sta::find_requireds

set out [open $::env(BUDGET_OUT) w]
puts $out "clock [get_property [get_clocks clk] period] $uncertainty(setup) $uncertainty(hold)"
puts $out "crossing $crossing_delay"

# Each net between units once: its driver's arrival, the earliest required time of its loads, the
# block port delays where it meets a port of the engine, and the unit ports on it
array set done {}
set sources {}
foreach path [lsort [array names unit_of]] {
  foreach unit_pin [get_pins -of_objects [get_cells $path]] {
    set net [get_nets -quiet -of_objects $unit_pin]
    if {$net eq {}} {
      continue
    }
    set net_name [get_full_name $net]
    if {[info exists done($net_name)]} {
      continue
    }
    set done($net_name) 1

    set arrival {}
    set load_arrival {}
    set required {}
    set driven 0
    set members {}
    set iterator [$net pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      set name [get_full_name $pin]
      if {[$pin is_leaf]} {
        if {[$pin is_driver]} {
          set arrival [pin_arrival $pin]
          set driven 1
        } elseif {[$pin is_load]} {
          set required [earlier $required [pin_required $pin]]
          set load_arrival [later $load_arrival [pin_arrival $pin]]
        }
        continue
      }
      set instance [file dirname $name]
      if {![info exists unit_of($instance)]} {
        continue
      }
      set port [$pin port_name]
      if {$port in {clk rst_n}} {
        set members {}
        break
      }
      set direction [get_property $pin direction]
      lappend members "$unit_of($instance):$port:$direction"
      set inside [get_nets -quiet $name]
      if {$inside eq {}} {
        continue
      }
      if {$direction eq "output"} {
        foreach driver [leaf_pins $inside driver] {
          set arrival [pin_arrival $driver]
          set driven 1
        }
      } else {
        foreach load [leaf_pins $inside load] {
          set required [earlier $required [pin_required $load]]
          set load_arrival [later $load_arrival [pin_arrival $load]]
        }
      }
    }
    $iterator finish
    if {![llength $members]} {
      continue
    }

    # Block ports on the net
    set block {}
    foreach port [get_ports -quiet -of_objects $net] {
      set port_name [get_full_name $port]
      set direction [get_property $port direction]
      foreach flag {max min} {
        if {[info exists port_delay($port_name,$direction,$flag)]} {
          lappend block "$direction:$flag:$port_delay($port_name,$direction,$flag)"
        }
      }
      if {$direction eq "input"} {
        set driven 1
        set arrival $load_arrival
      }
    }

    if {$arrival eq {}} {
      set arrival -
    }
    if {$required eq {}} {
      set required -
    }
    puts $out "net $net_name driven $driven arrival $arrival required $required block {$block} ports {$members}"
    if {[lsearch -glob $members *:output] >= 0} {
      lappend sources $net
    }
  }
}

# Glue between units: from a net that a unit drives, through the engine's own gates, to every net
# that a unit reads or that leaves the engine
proc block_figures {net} {
  set block {}
  foreach port [get_ports -quiet -of_objects $net] {
    set port_name [get_full_name $port]
    set direction [get_property $port direction]
    foreach flag {max min} {
      if {[info exists ::port_delay($port_name,$direction,$flag)]} {
        lappend block "$direction:$flag:$::port_delay($port_name,$direction,$flag)"
      }
    }
  }
  return $block
}

# A target is marked 1 where only inverters and buffers lie before it, which synthesis put on
# what is a plain wire of the RTL
proc glue_targets {net depth wire} {
  set targets {}
  if {$depth > 16} {
    return $targets
  }
  set iterator [$net pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {![$pin is_leaf] || ![$pin is_load]} {
      continue
    }
    set cell [$pin instance]
    if {[regexp {^(DFF|ASYNC|DHL|DLL|ICG|SDF)} [get_property $cell ref_name]]} {
      continue
    }
    set next_wire [expr {$wire && [regexp {^(INV|BUF|HB)} [get_property $cell ref_name]]}]
    set cell_pins [$cell pin_iterator]
    while {[$cell_pins has_next]} {
      set output [$cell_pins next]
      if {![$output is_driver]} {
        continue
      }
      set next [get_nets -quiet -of_objects $output]
      if {$next eq {}} {
        continue
      }
      set reads 0
      set next_pins [$next pin_iterator]
      while {[$next_pins has_next]} {
        set next_pin [$next_pins next]
        if {![$next_pin is_leaf] && [get_property $next_pin direction] eq "input"} {
          set reads 1
        }
      }
      $next_pins finish
      if {$reads || [llength [get_ports -quiet -of_objects $next]]} {
        lappend targets [list $next [pin_arrival $output] $next_wire]
      }
      lappend targets {*}[glue_targets $next [expr {$depth + 1}] $next_wire]
    }
    $cell_pins finish
  }
  $iterator finish
  return $targets
}

# Engine inputs are glue sources too, read at their loads
foreach port [all_inputs] {
  set net [get_nets -quiet [get_full_name $port]]
  if {[get_full_name $port] in {clk rst_n} || $net eq {}} {
    continue
  }
  set net_name [get_full_name $net]
  if {![info exists done($net_name)]} {
    set done($net_name) 1
    set arrival {}
    foreach load [leaf_pins $net load] {
      set arrival [later $arrival [pin_arrival $load]]
    }
    if {$arrival eq {}} {
      continue
    }
    puts $out "net $net_name driven 1 arrival $arrival required - block {[block_figures $net]} ports {}"
  }
  lappend sources $net
}

foreach source $sources {
  set targets [glue_targets $source 0 1]
  if {![llength $targets]} {
    continue
  }
  set names {}
  foreach target $targets {
    lassign $target net arrival wire
    set net_name [get_full_name $net]
    lappend names $net_name $wire
    if {![info exists done($net_name)]} {
      set done($net_name) 1
      if {$arrival eq {}} {
        set arrival -
      }
      puts $out "net $net_name driven 1 arrival $arrival required - block {[block_figures $net]} ports {}"
    }
  }
  puts $out "glue [get_full_name $source] to {$names}"
}
close $out
