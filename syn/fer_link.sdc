# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

# The integrator is given 30% of the cycle on each side of the block, enough
# for a register and a wire across the chip at the PHY and the media
# controller. The one port-to-port path, from media_rsp_class_i to
# media_rsp_ready_o (the class picks the credit that gates ready), is bounded
# by the two delays together and so has 40% of the cycle inside the block.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# all ports but the clock, the reset included
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
