# Slack per corner and unrouted nets of a routed unit

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# Write worst and total negative slack of every corner, in ps
foreach corner $::env(CORNERS) {
  foreach check {setup hold} min_max {-max -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"
close $report
puts "Wrote $report_file"
