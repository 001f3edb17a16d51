# akt_top timing constraints. Times are in picoseconds, the unit of the
# ASAP7 cell libraries.

# Core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
#
# Before the clock tree exists we allow 150 ps of skew and 50 ps of jitter.
# Synthesis estimates a tree of about 270 ps latency for this block, and
# unbalanced branches of such a tree differ by about half of that. The
# margin also covers the difference between synthesis's wire estimate, for
# which it builds, and the fan-out wires of its timing report. Once the
# tree is built, layout times the real skew and keeps the jitter alone
# (pnr/clock_tree_post.tcl).
set_clock_uncertainty -setup 200 [get_clocks clk]

# Design rules
#
# The timing report of synthesis times each net by its fan-out with no
# buffers, while synthesis plans its paths on buffers that layout would add.
# A path it built to meet the clock by its own estimate then showed up as
# failing in the report, behind a weak cell driving twenty loads with a slew
# of 500 ps, above the library's own limit of 320 ps. These limits make
# synthesis build those buffer trees itself, so the report times the netlist
# that layout gets, and they leave layout's repair some room under 320 ps.
set_max_transition 250 [current_design]
set_max_fanout 16 [current_design]

# Port budgets
#
# Every port faces a flop of the same clock in the surrounding chip, and we
# give each side 30% of the cycle for that flop, a few gates and the wire to
# the block edge (750 ps). A path straight through the block, such as rst
# to the valid outputs, keeps the remaining 1000 ps.
#
# For hold, the earliest input change is a flop's clock-to-output at the fast
# corner (about 35 ps) less 10 ps of skew between our clock tree and the
# neighbour's. An output must stay put for the receiving flop's hold time
# (up to 5 ps at the fast corner) plus the same 10 ps of skew.
set input_max [expr {0.3 * $clock_period}]
set input_min 25
set output_max [expr {0.3 * $clock_period}]
set output_min -15

# rst is timed like any other data input. It is a synchronous reset and has
# no buffer tree before placement, so it is not set as an ideal network.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Port drive and load
#
# Inputs are driven by the platform's smallest buffer, and each output sees
# about one gate input and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
