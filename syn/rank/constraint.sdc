set clock_period 1876
set io_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
