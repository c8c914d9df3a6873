# Quantock-D2D constraints, ASAP7 (times in ps)

set clock_period 2083
set input_delay_max 417
set input_delay_min 42
set output_delay_max 417
set output_delay_min 42

# Clock, virtual for a combinational unit synthesized alone
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}

# Port delays, a fifth of the period on the far side of each port
set data_inputs [delete_from_list [all_inputs] $clock_ports]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The reset synchronizer takes rst_n at any time and releases it on clk, so no path from the pin is timed.
# A unit synthesized alone may have no reset port.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
