# Port clock latency from the unit's own tree, then setup and hold repair

# Clock arrival at the register and macro clock pins, per corner
set latency_min {}
set latency_max {}
foreach corner $::env(CORNERS) {
  redirect_string_begin
  report_clock_latency -clocks i_clk -scenes $corner
  set text [redirect_string_end]
  if { ![regexp -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency$} $text -> early late] } {
    error "no clock latency of i_clk at corner $corner:\n$text"
  }
  puts [format "i_clk arrival at corner %s min %.1f max %.1f" $corner $early $late]
  lappend latency_min $early
  lappend latency_max $late
}

# The neighbouring units' registers sit on the same tree, so port_clk takes
# the earliest arrival of both corners for hold and the latest for setup. One
# latency serves both corners, so an input's hold check at the slow corner is
# pessimistic by the difference of the two trees and costs hold buffers.
# Source latency is used because a virtual clock's network latency is dropped
# once the clocks are propagated.
set latency_min [tcl::mathfunc::min {*}$latency_min]
set latency_max [tcl::mathfunc::max {*}$latency_max]
set_clock_latency -source -min $latency_min [get_clocks port_clk]
set_clock_latency -source -max $latency_max [get_clocks port_clk]
puts [format "port_clk source latency min %.1f max %.1f" $latency_min $latency_max]

# Repair against the new port timing. The flow's own repair would run before
# this hook, with ports still on an ideal clock, so config.mk skips it. Units
# with many short register-to-register paths (the result writer's queues, for
# example) need more hold buffers than the default limit allows.
estimate_parasitics -placement
repair_timing -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
