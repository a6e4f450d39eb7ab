set clock_period 1876

# PORT DELAYS
# The neighbouring logic takes 20% of the period on each side of a port for setup. For hold
# no external budget is assumed, so an input may change right at the edge and an output
# must hold until it.
set io_max_delay [expr {0.2 * $clock_period}]
set io_min_delay 0

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -max $io_max_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]
