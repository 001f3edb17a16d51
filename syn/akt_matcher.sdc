# Matcher synthesized alone, with the setup uncertainty and design rules of
# the whole block. Times are in picoseconds.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 200 [get_clocks clk]

set_max_transition 250 [current_design]
set_max_fanout 16 [current_design]

# Every port faces a flop of the same clock in the block around it, and each
# side gets 30% of the cycle, as in the block's own port budgets.
set input_max [expr {0.3 * $clock_period}]
set output_max [expr {0.3 * $clock_period}]
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min 25 [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min -15 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
