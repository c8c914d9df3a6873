# Layout constraints of one unit

set clock_period 2083
set input_delay_max 417
set input_delay_min 42
set output_delay_max 417
set output_delay_min 42

# Clock
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Reference of the port delays
# The flops on the far side of each port sit on the same chip clock tree as this unit's own, so the port delays
# count from the clock's arrival at one flop of the unit and follow the tree's insertion delay at each corner once
# it is built. Synthesis has no tree and times the ports from the ideal clock.
set reference_options {}
set clock_sinks {}
foreach pin [all_registers -clock clk -clock_pins] {
  lappend clock_sinks [list [get_full_name $pin] $pin]
}
if {[llength $clock_sinks] > 0} {
  set reference_options [list -reference_pin [lindex [lsort -index 0 $clock_sinks] 0 1]]
}

# Port delays, a fifth of the period on the far side of each port
# The unit reset comes from flops at the top level, so it is timed like any other input.
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max $input_delay_max -clock clk {*}$reference_options $inputs
set_input_delay -min $input_delay_min -clock clk {*}$reference_options $inputs
set_output_delay -max $output_delay_max -clock clk {*}$reference_options [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$reference_options [all_outputs]
