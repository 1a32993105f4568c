# 450 MHz, ASAP7 time unit is the picosecond
set clock_period 2222
set clock_uncertainty 50
set input_max [expr {0.30 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]

# The minimum delays split the hold uncertainty between the two units of a
# crossing path. A driver guarantees an arrival of clock_uncertainty -
# output_min after the clock and a receiver assumes input_min, so input_min +
# output_min must not exceed the uncertainty, or part of the hand-off is
# checked by neither unit.
set input_min [expr {0.5 * $clock_uncertainty}]
set output_min [expr {$clock_uncertainty - $input_min}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# PORTS
# A unit port is met by a register of another unit on the same clock tree, so
# the port delays count from the clock at a register of this unit. Counted
# from the ideal clock edge, every input would have to be padded by the whole
# insertion delay to meet hold.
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
