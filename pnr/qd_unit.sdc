# Layout constraints of one unit

set clock_period 2083
set input_delay_max 417
set input_delay_min 42
set output_delay_max 417
set output_delay_min 42

# Clock
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Clock of the neighbouring units
# The flops on the far side of each port sit behind the same clock tree as this unit's own, so the port delays are
# counted from a virtual clock with that tree's insertion delay. It is a source latency because a virtual clock's
# network latency is dropped once the tree is built. The same figure stands for the tree on clk until then.
set port_clock_latency 0
if {[info exists ::env(PORT_CLOCK_LATENCY)]} {
  set port_clock_latency $::env(PORT_CLOCK_LATENCY)
}
create_clock -name clk_port -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks clk_port]
set_clock_latency $port_clock_latency [get_clocks clk]

# Port delays, a fifth of the period on the far side of each port
# The unit reset comes from flops at the top level, so it is timed like any other input.
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max $input_delay_max -clock clk_port $inputs
set_input_delay -min $input_delay_min -clock clk_port $inputs
set_output_delay -max $output_delay_max -clock clk_port [all_outputs]
set_output_delay -min $output_delay_min -clock clk_port [all_outputs]
