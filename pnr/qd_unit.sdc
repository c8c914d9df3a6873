# Layout constraints of one unit

set clock_period 2083
set input_delay_max 417
set input_delay_min 42
set output_delay_max 417
set output_delay_min 42

# Clock
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Port delays, a fifth of the period on the far side of each port
# The unit reset comes from flops at the top level, so it is timed like any other input.
set inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -max $input_delay_max -clock clk $inputs
set_input_delay -min $input_delay_min -clock clk $inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
