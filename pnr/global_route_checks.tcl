# Slack per corner on global-route wires

set channel [open $::env(REPORTS_DIR)/5_1_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
}

close $channel
