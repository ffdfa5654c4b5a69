# Routed nets, slack per corner and the port delays' clock references, run
# at the end of the flow's final report

source [file join [file dirname [info script]] clock_sinks.tcl]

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

# Port delays as the flow left them, read back from the SDC. Each must refer
# to a clock sink of the unit's own tree.
set sdc [current_sdc [file join $::env(OBJECTS_DIR) final_checks.sdc]]
set unreferenced 0
set reference_pins {}
set port_delays {}
foreach line [split $sdc "\n"] {
  if { ![regexp {^set_(input|output)_delay (\S+) .* -(min|max) .*(\[get_ports \S+\])$} $line -> \
      direction delay bound ports] } {
    continue
  }
  if { [regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> pin] } {
    set referenced($ports,$bound) 1
    if { $pin ni $reference_pins } {
      lappend reference_pins $pin
    }
  } else {
    incr unreferenced
  }
  dict set port_delays [list $direction $bound $delay $ports] 1
}
set ports [expr {[llength [all_inputs]] - 1 + [llength [all_outputs]]}]
puts $report "port delays expected [expr {2 * $ports}] referenced [array size referenced]\
  unreferenced $unreferenced"
foreach pin $reference_pins {
  puts $report "port reference pin $pin"
}

# The tree has changed since the reference pins were chosen, so the final
# tree's earliest and latest sink of each corner are added as reference pins,
# and the slack below is the worse of the two
foreach corner $::env(CORNERS) {
  lassign [clock_extremes $corner] early early_sink late late_sink
  puts $report "corner $corner i_clk arrival min $early at $early_sink max $late at $late_sink"
  set sink(early) [sink_pin $early_sink]
  set sink(late) [sink_pin $late_sink]
  array set role {input,min early input,max late output,min late output,max early}
  foreach entry [dict keys $port_delays] {
    lassign $entry direction bound delay ports
    set_${direction}_delay -clock i_clk -reference_pin $sink($role($direction,$bound)) \
      -$bound -add_delay $delay [subst $ports]
  }
}

# Worst slack of each corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# One input-to-register hold path at the fast corner
redirect_string_begin
report_checks -from [all_inputs] -to [all_registers -data_pins] -path_delay min \
  -scenes BC -format full_clock_expanded
puts $report [redirect_string_end]
close $report
