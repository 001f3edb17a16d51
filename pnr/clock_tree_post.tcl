# After clock tree synthesis the skew is timed on the real tree, so the
# setup uncertainty drops to the clock's jitter
set_clock_uncertainty -setup 50 [get_clocks clk]
