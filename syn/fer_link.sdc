# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

# The integrator is given 30% of the cycle on each side of the block, enough
# for a register and a wire across the chip at the PHY and the media
# controller. The one port-to-port path, from media_rsp_class_i to
# media_rsp_ready_o (the class picks the credit that gates ready), is bounded
# by the two delays together and by the input latency below.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min 0

# Lower bound of the earliest clock arrival at a flop of the routed tree over
# both corners, which came out between 153 and 180 ps as the netlist changed.
# A value above the routed one would let input hold pass that the chip fails.
set insertion_min 145

create_clock -name clk -period $clock_period [get_ports clk_i]

# The inputs come from registers of the chip that hang on the same clock tree
# as this block's flops, so they launch on a virtual clock that carries the
# earliest insertion at the flops. The earliest is taken because hold at the
# inputs is checked at both corners against that one launch. The latency is a
# source latency, because a network latency on a virtual clock is dropped
# once the clocks are propagated.
create_clock -name clk_port -period $clock_period
set_clock_latency -source $insertion_min [get_clocks clk_port]

# The same latency on the ideal clock keeps the inputs as they were until the
# tree is built. The propagated tree then replaces it.
set_clock_latency $insertion_min [get_clocks clk]

set_clock_uncertainty 50 [all_clocks]

# all ports but the clock, the reset included
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_port $data_inputs
set_input_delay -min $input_delay_min -clock clk_port $data_inputs

# The outputs stay on the ideal clock. A capture at the tree's insertion
# would need one latency for both corners, spanning the earliest arrival at
# BC and the latest at WC, and with it the outputs missed hold at BC after
# routing. The ideal capture is the stricter check for setup, and the minimum
# output delay stands for the hold that the chip needs.
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
