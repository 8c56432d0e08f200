# Port delays and reset against the unit's own clock tree, then timing repair

# Earliest and latest clock leaf. RAM macros are left out, because the tree reaches them on shorter
# branches of their own, so only flip-flops stand for the neighbouring unit's registers.
set early_pin {}
set late_pin {}
foreach pin [all_registers -clock_pins] {
  if {[get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_memory]} {
    continue
  }
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {$early_pin eq {} || $early < $earliest} {
    set earliest $early
    set early_pin [get_full_name $pin]
  }
  if {$late_pin eq {} || $late > $latest} {
    set latest $late
    set late_pin [get_full_name $pin]
  }
}
puts "Port clock: earliest leaf $early_pin at $earliest, latest leaf $late_pin at $latest"

# The unit SDC reads the leaves from this variable, and times rst_n once it is set
set ::port_clock_leaves [list $early_pin $late_pin]
read_sdc $::env(PNR_SDC)
set_propagated_clock [all_clocks]

# The flow's own repair after the clock tree is switched off, because it would pad the input ports
# for hold against the ideal clock. It runs here instead, on the port delays above, and also mends
# recovery and removal at the reset pins.
estimate_parasitics -placement
repair_timing -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
