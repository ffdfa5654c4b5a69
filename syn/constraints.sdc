# Realgar-SCL timing constraints, 384 MHz on ASAP7 (units are picoseconds)

set clock_period 2604
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# The ports are timed against a virtual copy of i_clk with no latency while
# the clock is ideal. On the chip they connect to registers of neighbouring
# units on the same balanced tree, so once the tree exists syn/post_cts.tcl
# moves every port delay onto i_clk as seen at the unit's own earliest or
# latest clock sink.
create_clock -name port_clk -period $clock_period
set_clock_uncertainty 50 [get_clocks {i_clk port_clk}]

# Every port but the clock, the reset included
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]

set_input_delay -clock port_clk -max $input_delay_max $non_clock_inputs
set_input_delay -clock port_clk -min $input_delay_min $non_clock_inputs
set_output_delay -clock port_clk -max $output_delay_max [all_outputs]
set_output_delay -clock port_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2 [all_outputs]
