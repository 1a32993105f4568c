# 450 MHz, ASAP7 time unit is the picosecond
set clock_period 2222
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# A unit port is met by a register of another unit on the same clock tree, so
# the port delays get the budget of a top-level port and count from the clock
# at a register of this unit. Counted from the ideal clock edge, every input
# would have to be padded by the whole insertion delay to meet hold.
# The synchronized reset is an ordinary input here and is timed for recovery
# and removal like a data pin.
set port_clock {-clock clk}
set registers {}
catch {set registers [all_registers -edge_triggered -clock_pins]}
if {[llength $registers] > 0} {
  lappend port_clock -reference_pin [lindex $registers 0]
}

set_input_delay {*}$port_clock -max $input_max [all_inputs -no_clocks]
set_input_delay {*}$port_clock -min $input_min [all_inputs -no_clocks]
set_output_delay {*}$port_clock -max $output_max [all_outputs]
set_output_delay {*}$port_clock -min $output_min [all_outputs]
