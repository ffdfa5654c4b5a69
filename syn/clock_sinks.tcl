# Clock sinks and constraints read back, for the post-CTS and final hooks

# Earliest and latest i_clk sink of a corner, as {early early_sink late late_sink}
proc clock_extremes {corner} {
  redirect_string_begin
  report_clock_latency -clocks i_clk -scenes $corner
  set text [redirect_string_end]
  if { ![regexp -line \
      {^\s*([-0-9.]+)\s+network latency (\S+)\n\s+([-0-9.]+) network latency (\S+)$} \
      $text -> early early_sink late late_sink] } {
    error "no clock latency of i_clk at corner $corner:\n$text"
  }
  return [list $early $early_sink $late $late_sink]
}

# Names from the report are plain, and get_pins takes brackets as a pattern
proc sink_pin {name} {
  set pin [get_pins [string map {[ \\[ ] \\]} $name]]
  if { [llength $pin] != 1 } {
    error "clock sink $name not found"
  }
  return $pin
}

# The constraints as timing holds them now, written to path and read back
proc current_sdc {path} {
  write_sdc $path
  set handle [open $path]
  set sdc [read $handle]
  close $handle
  return $sdc
}
