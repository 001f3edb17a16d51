# Pixel monitor of one link, synthesized alone. Times are in picoseconds.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty and design rules of the whole block
set_clock_uncertainty -setup 200 [get_clocks clk]
set_max_transition 250 [current_design]
set_max_fanout 16 [current_design]

# Port budgets of the whole block. The lane's tap and mask outcome leave its
# compare stage, and the register block's requests and the counters' steps
# meet registers on the other side, so 30% of the cycle on each side covers
# them.
set input_max [expr {0.3 * $clock_period}]
set input_min 25
set output_max [expr {0.3 * $clock_period}]
set output_min -15

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# The settings are the register block's own flops, levels that change only on
# a register write, so they get a flop's output and a wire (150 ps) rather
# than a port's budget.
set settings [get_ports {hot_interval* hot_nominate* hot_threshold* mask_link auto_link}]
set_input_delay -clock clk -max 150 $settings
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
