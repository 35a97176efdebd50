# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

# As for the link, the integrator is given 30% of the cycle on each side of
# the block.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set async_inputs [get_ports {pf_i holdup_low_i}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The power-fail inputs come from the supervisor's own clock and enter only
# through the synchronizer wrapper, so no path from them is timed.
set_false_path -from $async_inputs

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
