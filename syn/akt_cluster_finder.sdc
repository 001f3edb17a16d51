# Cluster finder of one link, synthesized alone. Times are in picoseconds.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# The setup uncertainty and design rules of the whole block, so that this
# run predicts the unit's paths in the full build
set_clock_uncertainty -setup 200 [get_clocks clk]
set_max_transition 250 [current_design]
set_max_fanout 16 [current_design]

# The lane entry comes from the link lane's entry register into the finder's
# own, and the outputs are registers that feed the ingress queue's input
# register through the bypass select. We give the lane's register and its
# wire 150 ps on the way in, and the select and wire 30% of the cycle on the
# way out. rst keeps the block's port budget.
set entry_inputs [get_ports {in_valid in_entry*}]
set_input_delay -clock clk -max 150 $entry_inputs
set_input_delay -clock clk -min 25 $entry_inputs
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] [get_ports rst]
set_input_delay -clock clk -min 25 [get_ports rst]
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min -15 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
