# Goldfield feed handler constraints, ASAP7 (times in ps)

set clock_period 2560
set io_max_delay 512
set io_min_delay 20

create_clock -name clk -period $clock_period [get_ports clk]

# The same clock as the engine's, with the same uncertainty: 20 ps of cycle jitter of the clock
# divided down from the SerDes and 30 ps of skew and on-chip variation for setup, the 20 ps of skew
# and variation alone for hold
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Every data port has a maximum and a minimum delay
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# rst_n only reaches asynchronous reset pins
set_false_path -from [get_ports rst_n]
