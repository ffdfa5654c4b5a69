# Routed nets and slack per corner, run at the end of the flow's final report

set report [open $::env(REPORTS_DIR)/6_final_checks.rpt w]

# Routed and unrouted signal nets
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Worst slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $report
