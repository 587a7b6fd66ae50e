# Ophiuroid-BDT timing constraints
# Times are in picoseconds, the time unit of the ASAP7 standard-cell libraries.

# Clock
set clock_period 1739.0
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Clock of the registers outside the block
# The logic on the other side of every port is clocked from the same root through a tree like
# the block's own, so the port delays count from a virtual clock of the same period. Its edge
# stands at the block's registers: before the tree is built both clocks are ideal, and after it
# the layout gives this clock the tree's insertion delay as its source latency.
create_clock -name port_clock -period $clock_period

# Port budgets, as shares of the period
# Logic outside the block takes 40% of the period at each port, leaving 60% inside.
# The minimum delays give the flops at the ports a small hold margin.
set input_delay_max [expr {0.40 * $clock_period}]
set input_delay_min [expr {0.02 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min [expr {0.02 * $clock_period}]

# Inputs, reset included
# The synchronous reset is timed like any other data input.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock port_clock $data_inputs
set_input_delay -min $input_delay_min -clock port_clock $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock port_clock [all_outputs]
set_output_delay -min $output_delay_min -clock port_clock [all_outputs]
