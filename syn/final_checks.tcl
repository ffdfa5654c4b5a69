# Routed nets, slack per corner and the port clock latency, run at the end
# of the flow's final report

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

# Port clock latency as the final timing holds it, read back from the SDC
set sdc_file [file join $::env(OBJECTS_DIR) final_checks.sdc]
write_sdc $sdc_file
set handle [open $sdc_file]
set sdc [read $handle]
close $handle
foreach bound {min max} {
  if { [regexp -line "^set_clock_latency -source -$bound (\\S+) \\\[get_clocks \\{port_clk\\}\\\]" $sdc -> value] } {
    set latency($bound) $value
  } else {
    set latency($bound) none
  }
}
puts $report "port_clk source latency min $latency(min) max $latency(max)"

# One input-to-register hold path at the fast corner
redirect_string_begin
report_checks -from [all_inputs] -to [all_registers -data_pins] -path_delay min \
  -scenes BC -format full_clock_expanded
puts $report [redirect_string_end]
close $report
