# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

# The integrator is given 30% of the cycle on each side of the block, enough
# for a register and a wire across the chip at the PHY and the media
# controller. The one port-to-port path, from media_rsp_class_i to
# media_rsp_ready_o (the class picks the credit that gates ready), is bounded
# by the two delays together and by the spread of the port clock below.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min 0

# insertion delay of the routed tree at the registers
set insertion_min 179
set insertion_max 356

create_clock -name clk -period $clock_period [get_ports clk_i]

# The ports are timed against registers of the chip that hang on the same
# clock tree, so they run on a virtual clock delayed by the tree's insertion
# at this block's registers: the earliest arrival at the fast corner and the
# latest at the slow corner, since one latency serves both corners. Inputs
# launch at the earliest for hold and at the latest for setup, and outputs
# capture the other way round. The register-file macros, which the tree
# clocks earlier, are left out, because the registers that face the ports
# outside the block are flops. The latency is a source latency, because a
# network latency on a virtual clock is dropped once the clocks are
# propagated.
create_clock -name clk_chip -period $clock_period
set_clock_latency -source -min $insertion_min [get_clocks clk_chip]
set_clock_latency -source -max $insertion_max [get_clocks clk_chip]

# Until the tree is built the registers are taken at the latest insertion,
# which the tree holds to within the uncertainty at the slow corner. The
# propagated tree replaces this latency.
set_clock_latency $insertion_max [get_clocks clk]

set_clock_uncertainty 50 [all_clocks]

# Hold at the outputs carries 20 ps more uncertainty, because at the fast
# corner their routed slack came out 30 to 46 ps below the global-route
# estimate on which the hold repair aims 20 ps past zero. Paths between
# registers see a shift of the tree at both ends, but an output is captured
# on the fixed virtual clock. With 30 ps more the hold buffers crowded the
# channels between the macros past what global routing could take, and with
# 20 ps the outputs still miss hold at the fast corner after routing.
set_clock_uncertainty -hold -from [get_clocks clk] -to [get_clocks clk_chip] 70

# all ports but the clock, the reset included
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_chip $data_inputs
set_input_delay -min $input_delay_min -clock clk_chip $data_inputs
set_output_delay -max $output_delay_max -clock clk_chip [all_outputs]
set_output_delay -min $output_delay_min -clock clk_chip [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
