# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3000

# As for the link, the integrator is given 30% of the cycle on each side of
# the block.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min 0

# Lower bound of the earliest clock arrival at a flop of the routed tree over
# both corners, which came out at 168.9 to 190.9 ps in three layouts. A value
# above the routed one would let port hold pass that the chip fails.
set insertion_min 120

create_clock -name clk -period $clock_period [get_ports clk_i]

# The ports launch and capture on a virtual clock that carries the earliest
# insertion at the flops, because the chip's registers at the other end hang
# on the same tree as this block's flops. The outputs stay on it too, unlike
# the link's: the read-miss path from md_valid_i and md_id_i to mc_valid_o
# runs from port to port, and an ideal capture would take the latency out of
# its budget. The latency is a source latency, because a network latency on
# a virtual clock is dropped once the clocks are propagated.
create_clock -name clk_port -period $clock_period
set_clock_latency -source $insertion_min [get_clocks clk_port]

# The same latency on the ideal clock keeps the ports as they were until the
# tree is built. The propagated tree then replaces it.
set_clock_latency $insertion_min [get_clocks clk]

set_clock_uncertainty 50 [all_clocks]

# The reset is among the data inputs. Its release is synchronous to clk_i,
# so once the tree is built the input delays time its recovery and removal
# at the flops.
set async_inputs [get_ports {pf_i holdup_low_i}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_port $data_inputs
set_input_delay -min $input_delay_min -clock clk_port $data_inputs
set_output_delay -max $output_delay_max -clock clk_port [all_outputs]
set_output_delay -min $output_delay_min -clock clk_port [all_outputs]

# The power-fail inputs come from the supervisor's own clock and enter only
# through the synchronizer wrapper, so no path from them is timed.
set_false_path -from $async_inputs

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
