# Port timing from the unit's own clock tree, then setup and hold repair

source [file join [file dirname [info script]] clock_sinks.tcl]

# The earliest and latest clock sink of each corner, from the register and
# macro clock pins
set early_sinks {}
set late_sinks {}
foreach corner $::env(CORNERS) {
  lassign [clock_extremes $corner] early early_sink late late_sink
  puts [format "i_clk arrival at corner %s min %.1f at %s max %.1f at %s" \
    $corner $early $early_sink $late $late_sink]
  if { $early_sink ni $early_sinks } {
    lappend early_sinks $early_sink
  }
  if { $late_sink ni $late_sinks } {
    lappend late_sinks $late_sink
  }
}

proc sink_pins {names} {
  return [lmap name $names {sink_pin $name}]
}
set early_pins [sink_pins $early_sinks]
set late_pins [sink_pins $late_sinks]

# Every port delay moves from port_clk to i_clk at those sinks. The
# neighbouring units sit on the same tree, so an input is launched at the
# earliest sink for hold and the latest for setup, and an output is captured
# at the latest for hold and the earliest for setup. A reference pin follows
# the tree at every corner, where one latency on port_clk would hold for both.
# Where the extreme sink differs between corners each one is given, and the
# worse of the two is timed.
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]
set sdc [current_sdc [file join $::env(OBJECTS_DIR) port_delays.sdc]]
set delays {}
foreach line [split $sdc "\n"] {
  if { [string first port_clk $line] < 0 || ![string match set_*_delay* $line] } {
    continue
  }
  if { ![regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{port_clk\}\] -(min|max) -add_delay (\[get_ports \{.+\}\])$} \
      $line -> direction delay bound ports] } {
    error "port delay not understood: $line"
  }
  lappend delays [list $direction $bound $delay [subst $ports]]
}
if { [llength $delays] != 2 * ([llength $inputs] + [llength $outputs]) } {
  error "[llength $delays] port delays on port_clk for [llength $inputs] inputs and [llength $outputs] outputs"
}

unset_input_delay -clock port_clk $inputs
unset_output_delay -clock port_clk $outputs
delete_clock [get_clocks port_clk]
array set reference [list input,min $early_pins input,max $late_pins \
  output,min $late_pins output,max $early_pins]
foreach entry $delays {
  lassign $entry direction bound delay port
  foreach pin $reference($direction,$bound) {
    set_${direction}_delay -clock i_clk -reference_pin $pin -$bound -add_delay $delay $port
  }
}
puts "port delays [llength $delays] moved to i_clk, early at $early_sinks, late at $late_sinks"

# Repair against the new port timing. The flow's own repair would run before
# this hook, with ports still on an ideal clock, so config.mk skips it and the
# same repair runs here. Units with many short register-to-register paths (the
# result writer's queues, for example) need more hold buffers than its limit
# allows, so a second hold repair follows with room for more. A repair that
# reaches its buffer limit can stop with an error, and the layout then goes on
# so that the final report shows the slack left.
estimate_parasitics -placement
foreach repair [list \
    [list -hold_margin $::env(HOLD_SLACK_MARGIN)] \
    [list -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50]] {
  if { [catch { repair_timing {*}$repair -verbose } message] } {
    puts "repair_timing $repair stopped: $message"
  }
}
detailed_placement
check_placement -verbose
