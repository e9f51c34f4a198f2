# Yellowlegs-TOE constraints (ASAP7, times in ps)

current_design yl_toe

# Core clock at 425 MHz
set clk_period 2353
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Clock tree insertion delay
# The flops beside the block on the die hang on the same balanced clock tree, so the
# port budget is referenced to a virtual clock that arrives with that tree's insertion
# delay. Until the tree is built clk_i carries the same delay as ideal latency, which
# cancels it. Afterwards clk_i is propagated, and a minimum delay of zero then means a
# neighbour flop clocked at the insertion delay, not at the ideal edge.
set clk_insertion 150
set_clock_latency $clk_insertion [get_clocks clk_i]
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_insertion [get_clocks clk_io]

# Port budget
# The neighbouring logic on the die gets 20 % of the cycle on each side of a port.
# The minimum delays are zero, as if the neighbouring flops had no clock-to-output delay.
set io_max_delay [expr {0.2 * $clk_period}]
set io_min_delay 0
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk_io -max $io_max_delay $data_inputs
set_input_delay -clock clk_io -min $io_min_delay $data_inputs
set_output_delay -clock clk_io -max $io_max_delay [all_outputs]
set_output_delay -clock clk_io -min $io_min_delay [all_outputs]

# Reset exception
# rst_ni is asynchronous and reaches only the clear pins of the reset synchronizer,
# which releases the design on a clock edge, so no timing check from the pin applies.
set_false_path -from [get_ports rst_ni]
