# Constraints of one unit of a block laid out alone (times in ps)

set clock_period 2560

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty, as in the block constraints. Setup keeps 50 ps for the cycle jitter of the clock
# divided down from the SerDes (20 ps) and for skew between the unit trees and on-chip variation,
# which the corner libraries do not model (30 ps). Hold keeps 20 ps for the skew and variation
# alone, since both ends of a hold check see the same edge.
set setup_uncertainty 50
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# In the block every register hangs on one balanced clock tree, so the neighbouring unit's register
# at the far end of a port path sees the clock about as late as ours. Until the tree is built the
# clock is ideal everywhere and the delays count from its edge. After the tree, port_clock.tcl reads
# this file again with the unit's earliest and latest clock leaves, and the delays then count from
# the clock's arrival there, at each corner. The early leaf times input hold and output setup, the
# late leaf input setup and output hold, so a neighbour anywhere on a tree as wide as ours is met.
set early_leaf {}
set late_leaf {}
if {[info exists ::port_clock_leaves]} {
  lassign $::port_clock_leaves early_pin late_pin
  set early_leaf [list -reference_pin [get_pins $early_pin]]
  set late_leaf [list -reference_pin [get_pins $late_pin]]
}

# Port budgets of the unit's block (PNR_BUDGETS, syn/pnr/BLOCK_budgets.tcl), for the unit that
# PNR_UNIT names. A port that no row names carries a constant or is read by nothing in the block, so
# its input counts from the edge and its output may take the whole period. The uncertainty of a path
# between units is charged once, at the register that captures it, so an output port is given it
# back.
source $::env(PNR_BUDGETS)
set unit $::env(PNR_UNIT)

proc budget_ports {port bits} {
  if {$bits eq {}} {
    return [get_ports $port]
  }
  set names {}
  foreach range $bits {
    lassign [split $range -] first last
    if {$last eq {}} {
      set last $first
    }
    for {set bit $first} {$bit <= $last} {incr bit} {
      lappend names "$port\[$bit\]"
    }
  }
  return [get_ports $names]
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 0 {*}$late_leaf $data_inputs
set_input_delay -clock clk -min 0 {*}$early_leaf $data_inputs
set_output_delay -clock clk -max [expr {-$setup_uncertainty}] {*}$early_leaf [all_outputs]
set_output_delay -clock clk -min $hold_uncertainty {*}$late_leaf [all_outputs]

foreach {row_unit port direction bits boundary early} $port_budgets {
  if {$row_unit ne $unit} {
    continue
  }
  set ports [budget_ports $port $bits]
  if {$direction eq "in"} {
    set_input_delay -clock clk -max $boundary {*}$late_leaf $ports
    set_input_delay -clock clk -min $early {*}$early_leaf $ports
  } else {
    set_output_delay -clock clk -max [expr {$clock_period - $boundary - $setup_uncertainty}] {*}$early_leaf $ports
    set_output_delay -clock clk -min [expr {$hold_uncertainty - $early}] {*}$late_leaf $ports
  }
}

# rst_n is the block's synchronized reset. Before placement it has no buffer tree, so it is not
# timed. Once the tree is built it is a synchronous input: half the period goes to the block's
# tree from the synchronizer to this unit, the rest to the unit's own tree and the recovery time.
# A unit whose flops have no reset (the store's link banks) has no such port.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] && [info exists ::port_clock_leaves]} {
  unset_path_exceptions -from $reset_port
  set_input_delay -clock clk -max [expr {$clock_period / 2}] {*}$late_leaf $reset_port
  set_input_delay -clock clk -min 0 {*}$early_leaf $reset_port
} elseif {[llength $reset_port]} {
  set_false_path -from $reset_port
}
