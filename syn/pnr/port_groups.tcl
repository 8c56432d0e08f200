# Ports of paths that run from an input straight to an output, kept together on the die edge

# The pin placer otherwise spreads them over a die that is sized for thousands of pins, and such a
# path then crosses the die twice within its budget. Every output whose fan-in reaches inputs
# through logic alone forms a group with those inputs, and groups that share a port are merged.
set skipped [list [get_full_name [get_ports clk]] [get_full_name [get_ports rst_n]]]
foreach port [all_inputs] {
  set input([get_full_name $port]) 1
}

# The flow sources this file inside a procedure, so the table is passed by name
proc group_root {table name} {
  upvar 1 $table parent
  while {$parent($name) ne $name} {
    set name $parent($name)
  }
  return $name
}

array set parent {}
foreach output [all_outputs] {
  set output_name [get_full_name $output]
  set sources {}
  foreach pin [get_fanin -to $output -startpoints_only] {
    set name [get_full_name $pin]
    if {[info exists input($name)] && [lsearch -exact $skipped $name] < 0} {
      lappend sources $name
    }
  }
  if {$sources eq {}} {
    continue
  }
  foreach name [concat [list $output_name] $sources] {
    if {![info exists parent($name)]} {
      set parent($name) $name
    }
  }
  foreach name $sources {
    set parent([group_root parent $name]) [group_root parent $output_name]
  }
}

array set members {}
foreach name [array names parent] {
  lappend members([group_root parent $name]) $name
}
foreach root [array names members] {
  puts "Port group of [llength $members($root)] ports: [lsort $members($root)]"
  set_io_pin_constraint -group -pin_names $members($root)
}
