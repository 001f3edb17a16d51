# A bank front end or cell allocator synthesized alone. Times are in
# picoseconds.

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# The setup uncertainty and design rules of the whole block, so that this
# run predicts the unit's paths in the full build
set_clock_uncertainty -setup 200 [get_clocks clk]
set_max_transition 250 [current_design]
set_max_fanout 16 [current_design]

# The unit's neighbours are the buffer manager, the network and the matcher,
# which register or decide close to their edges. We keep the block's port
# budget of 30% of the cycle on both sides, so a path that leaves for the
# grant and comes back is split at the ports.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 25 $data_inputs
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min -15 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
