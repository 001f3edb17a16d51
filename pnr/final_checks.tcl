# Slack per corner and unrouted nets of the final layout

set channel [open $::env(REPORTS_DIR)/6_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# A signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted"

close $channel
