# Vihren-CAL timing constraints

# Define the 480 MHz clock, times in ps
set clk_period 2083.0
create_clock -name clk -period $clk_period [get_ports clk]

# Keep 60 ps of setup uncertainty for clock jitter and margin, and 10 ps of hold
# uncertainty for the skew left between two branches of a balanced tree
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold 10.0 [get_clocks clk]

# Model every neighbour as a flop on the same balanced clock tree. Its data leaves one
# insertion delay plus a clock-to-output after the edge at the port, and its capturing
# flop sees the edge one insertion delay late, so the output minimum delay is negative.
# The insertion delay is taken from the clock tree report of vhc_table_mgr (SE, 16
# converters, syn/clock_report.tcl after clock tree synthesis), whose sinks see 244.1 to
# 490.5 ps at BC. It sits at the low end of the deepest unit's tree and above the
# shallower trees of the other units, so some units buffer their inputs for hold and
# others their outputs.
# The clock-to-output is the fastest entry of the BC table of DFFHQNx1 (CLK to QN falling).
set clock_insertion_delay 240.0
set clock_to_output_min 32.0

# Hold 60 ps more at every output. The flow's last hold repair follows global routing,
# where the estimated clock tree came out 23.5 to 51 ps slower than the extracted one, and
# only outputs lose by that, because their capturing clock is outside the design. Sign-off
# timing keeps this margin too.
set output_hold_margin 60.0

# Budget 20% of the cycle to the logic outside each port
set input_delay_max [expr {0.20 * $clk_period}]
set input_delay_min [expr {$clock_insertion_delay + $clock_to_output_min}]
set output_delay_max [expr {0.20 * $clk_period}]
set output_delay_min [expr {-($clock_insertion_delay + $output_hold_margin)}]

# Constrain every port but the clock. The reset input keeps the same delays: in a unit
# it comes from the reset synchronizer's flop, and at the top level it reaches only the
# synchronizer's asynchronous clear, whose recovery and removal these delays also cover.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
