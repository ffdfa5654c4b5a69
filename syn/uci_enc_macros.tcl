# Placement of the UCI encoder's two register files

# The macro placer put the first macro's pin edge at x = 9.521 um, where an M3
# and an M5 track both fall inside its pins. The router then drops vias into
# the pins, and their M4 landings end 20 nm from the macro's own VDD and VSS
# straps (314 M4 spacing faults). We keep the placer's rows and orientation,
# and move that macro 17 nm left so that its pin edge has the track phase
# (a multiple of 0.144 um) of the second macro, which routes clean.
set macro_y 68.616
foreach {row x} {0 1.144 1 11.656} {
  place_macro \
    -macro_name "u_back.u_buffer.g_macros.g_rows\\\[$row\\\].g_columns\\\[0\\\].g_128x64.u_macro" \
    -location [list $x $macro_y] \
    -orientation R180
}
