# Constraints of one unit laid out alone (times in ps)

set clock_period 2560

# A unit port is a share of a path that crosses units, so each side gets a fifth of the period.
set io_max_delay 512
set io_min_delay 20

create_clock -name clk -period $clock_period [get_ports clk]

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

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_max_delay {*}$late_leaf $data_inputs
set_input_delay -clock clk -min $io_min_delay {*}$early_leaf $data_inputs
set_output_delay -clock clk -max $io_max_delay {*}$early_leaf [all_outputs]
set_output_delay -clock clk -min $io_min_delay {*}$late_leaf [all_outputs]

# rst_n only reaches the asynchronous inputs of the reset synchronizer at the top, so in a unit it is
# the synchronized reset and is not timed as data.
set_false_path -from [get_ports rst_n]
