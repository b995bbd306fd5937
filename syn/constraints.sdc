# Vihren-CAL timing constraints

# Define the 480 MHz clock, times in ps
set clk_period 2083.0
create_clock -name clk -period $clk_period [get_ports clk]

# Budget 20% of the cycle to the logic outside each port. The minimum delays are zero, so
# hold is checked against a launch at the clock edge.
set input_delay_max [expr {0.20 * $clk_period}]
set input_delay_min 0.0
set output_delay_max [expr {0.20 * $clk_period}]
set output_delay_min 0.0

# Constrain every port but the clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
