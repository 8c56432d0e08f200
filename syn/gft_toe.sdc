# Goldfield-TOE constraints, ASAP7 (times in ps)

set clock_period 2560
set io_max_delay 512
set io_min_delay 20

# The strategy logic beside the engine decides late in the cycle, so its arm,
# late word, commit and abort inputs arrive 1.1 ns after the clock. Their
# earliest arrival is that of every other port.
set strategy_max_delay 1100
set strategy_min_delay 20

create_clock -name clk -period $clock_period [get_ports clk]

# Setup keeps 50 ps for the cycle jitter of the clock divided down from the SerDes (20 ps) and
# for clock skew and on-chip variation, which the corner libraries do not model (30 ps). Hold
# keeps 20 ps for the skew and variation alone, since both ends of a hold check see the same edge.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set strategy_inputs [get_ports {stg_toe_arm_* stg_toe_late_* stg_toe_commit stg_toe_abort}]
set other_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set other_inputs [delete_from_list $other_inputs $strategy_inputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $other_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $strategy_inputs

# Every data port has a maximum and a minimum delay of its own group
set_input_delay -clock clk -max $io_max_delay $other_inputs
set_input_delay -clock clk -min $io_min_delay $other_inputs
set_input_delay -clock clk -max $strategy_max_delay $strategy_inputs
set_input_delay -clock clk -min $strategy_min_delay $strategy_inputs

set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# rst_n only reaches the asynchronous inputs of the reset synchronizer, whose
# release is timed from its own flops.
set_false_path -from [get_ports rst_n]
