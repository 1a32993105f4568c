# 450 MHz, ASAP7 time unit is the picosecond
set clock_period 2222
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# RESET
# The reset input only feeds the two-flop synchronizer, and the synchronized
# reset is unbuffered until placement, so only data pins are timed here.
set_false_path -from [get_ports rst_n]
