# Realgar-SCL timing constraints, 384 MHz on ASAP7 (units are picoseconds)

set clock_period 2604
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]

# Hold at a crossing: the source keeps its output until 20 ps after its own
# latest clock sink, and the sink may rely on exactly that
set hold_guard 20
set input_delay_min $hold_guard
set output_delay_min [expr {-$hold_guard}]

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

# Signals between units. Each has one arrival time after the clock edge. Its
# source must drive it by then, and its sinks may take it a wire later, so on
# every path between two units the source's output delay and the sink's input
# delay add up to the period plus the wire, and each unit's own layout times
# its part. No unit has a path from an input to an output (the host's paths
# between the block's pins and the units aside, which start or end at a pin),
# so no path crosses more than two units. A wire across the block is given
# 130 ps. Arrivals sit between the two sides' logic as make synth of each unit
# found it, with both units' clock spread (up to 250 ps) on top. Ports not
# named here are pins of the block and keep the shares above.
# Columns: arrival, wire, source unit and port, sink units and ports.
set unit_signals {
  {400 260 {rsl_host o_clear} {rsl_slot_seq i_clear} {rsl_llr_gather i_clear} {rsl_result_writer i_clear} {rsl_uci_enc i_clear} {rsl_rate_recover i_clear} {rsl_code_construct i_clear} {rsl_sc_engine i_clear}}
  {400 130 {rsl_host o_region_base} {rsl_slot_seq i_region_base} {rsl_llr_gather i_region_base}}
  {400 130 {rsl_host o_region_count} {rsl_slot_seq i_region_count} {rsl_llr_gather i_region_count}}
  {500 130 {rsl_rate_recover o_hist_report_tag} {rsl_slot_seq i_hist_report_tag}}
  {550 130 {rsl_rate_recover o_buffer_full} {rsl_sc_engine i_mother_full}}
  {550 130 {rsl_rate_recover o_buffer_job} {rsl_sc_engine i_mother_job}}
  {550 130 {rsl_rate_recover o_llr_ready} {rsl_llr_gather i_llr_ready}}
  {550 130 {rsl_slot_seq o_range_base} {rsl_llr_gather i_range_base}}
  {600 130 {rsl_code_construct o_tables_valid} {rsl_sc_engine i_tables_valid}}
  {600 130 {rsl_slot_seq o_claim_regions} {rsl_llr_gather i_claim_regions}}
  {600 130 {rsl_slot_seq o_claim_tag} {rsl_llr_gather i_claim_tag}}
  {650 130 {rsl_host o_pay_last} {rsl_uci_enc i_pay_last}}
  {650 130 {rsl_slot_seq o_range_tag} {rsl_llr_gather i_range_tag}}
  {650 130 {rsl_slot_seq o_stage} {rsl_result_writer i_stage}}
  {700 130 {rsl_llr_gather o_drop} {rsl_host i_drop}}
  {700 130 {rsl_slot_seq o_abort_slot_ctx} {rsl_llr_gather i_abort_slot_ctx} {rsl_rate_recover i_abort_slot_ctx} {rsl_code_construct i_abort_slot_ctx} {rsl_sc_engine i_abort_slot_ctx}}
  {700 130 {rsl_slot_seq o_uci} {rsl_uci_enc i_job}}
  {750 130 {rsl_result_writer o_direct_room} {rsl_slot_seq i_direct_room}}
  {750 130 {rsl_result_writer o_stage_ready} {rsl_slot_seq i_stage_ready}}
  {750 130 {rsl_slot_seq o_abort_valid} {rsl_llr_gather i_abort_valid} {rsl_rate_recover i_abort_valid} {rsl_code_construct i_abort_valid} {rsl_sc_engine i_abort_valid}}
  {750 130 {rsl_slot_seq o_stage_valid} {rsl_result_writer i_stage_valid}}
  {850 130 {rsl_code_construct o_tables} {rsl_sc_engine i_tables}}
  {850 130 {rsl_slot_seq o_job} {rsl_llr_gather i_job}}
  {900 130 {rsl_rate_recover o_construct_start} {rsl_code_construct i_start}}
  {900 130 {rsl_rate_recover o_hist_report} {rsl_slot_seq i_hist_report}}
  {900 130 {rsl_slot_seq o_claim_valid} {rsl_llr_gather i_claim_valid}}
  {900 130 {rsl_slot_seq o_entries_used} {rsl_host i_table_used}}
  {900 130 {rsl_slot_seq o_job_valid} {rsl_llr_gather i_job_valid}}
  {950 130 {rsl_rate_recover o_mother_llr} {rsl_sc_engine i_mother_llr}}
  {950 130 {rsl_slot_seq o_busy} {rsl_host i_seq_busy}}
  {1000 130 {rsl_rate_recover o_construct_job} {rsl_code_construct i_a} {rsl_code_construct i_e} {rsl_code_construct i_kind} {rsl_code_construct i_slot_ctx}}
  {1000 130 {rsl_slot_seq o_open_slots} {rsl_host i_open_slots}}
  {1000 130 {rsl_slot_seq o_release_valid} {rsl_llr_gather i_release_valid}}
  {1000 130 {rsl_uci_enc o_pay_ready} {rsl_host i_pay_ready}}
  {1050 130 {rsl_slot_seq o_release_regions} {rsl_llr_gather i_release_regions}}
  {1050 130 {rsl_slot_seq o_uci_valid} {rsl_uci_enc i_job_valid}}
  {1100 130 {rsl_host o_pay_req_ready} {rsl_uci_enc i_pay_req_ready}}
  {1100 130 {rsl_llr_gather o_core_job_valid} {rsl_rate_recover i_job_valid}}
  {1100 130 {rsl_result_writer o_rec_valid} {rsl_host i_rec_valid}}
  {1100 130 {rsl_result_writer o_uci_done_ready} {rsl_uci_enc i_done_ready}}
  {1100 130 {rsl_slot_seq o_range_count} {rsl_llr_gather i_range_count}}
  {1100 130 {rsl_uci_enc o_job_ready} {rsl_slot_seq i_uci_ready}}
  {1150 130 {rsl_host o_adaptive_list} {rsl_slot_seq i_adaptive_list}}
  {1150 130 {rsl_host o_early_term} {rsl_slot_seq i_early_term}}
  {1150 130 {rsl_host o_fast_nodes} {rsl_slot_seq i_fast_nodes}}
  {1150 130 {rsl_llr_gather o_range_ok} {rsl_slot_seq i_range_ok}}
  {1150 130 {rsl_sc_engine o_outcome_valid} {rsl_slot_seq i_outcome_valid}}
  {1150 130 {rsl_slot_seq o_range_valid} {rsl_llr_gather i_range_valid}}
  {1150 130 {rsl_uci_enc o_pay_req_valid} {rsl_host i_pay_req_valid}}
  {1200 130 {rsl_host o_desc_valid} {rsl_slot_seq i_desc_valid}}
  {1200 130 {rsl_host o_pay_valid} {rsl_uci_enc i_pay_valid}}
  {1250 130 {rsl_host o_job_halted} {rsl_slot_seq i_job_halted}}
  {1250 130 {rsl_llr_gather o_llr_valid} {rsl_rate_recover i_llr_valid}}
  {1250 130 {rsl_rate_recover o_hist_valid} {rsl_host i_hist_valid}}
  {1250 130 {rsl_result_writer o_handoff} {rsl_slot_seq i_handoff}}
  {1250 130 {rsl_slot_seq o_outcome_ready} {rsl_sc_engine i_outcome_ready}}
  {1300 130 {rsl_rate_recover o_construct_entry} {rsl_code_construct i_entry}}
  {1300 130 {rsl_result_writer o_handoff_valid} {rsl_slot_seq i_handoff_valid}}
  {1300 130 {rsl_result_writer o_rec} {rsl_host i_rec}}
  {1300 130 {rsl_sc_engine o_abort_busy} {rsl_slot_seq i_abort_busy}}
  {1300 130 {rsl_uci_enc o_done_valid} {rsl_result_writer i_uci_done_valid}}
  {1300 130 {rsl_uci_enc o_pay_req_beats} {rsl_host i_pay_req_beats}}
  {1350 130 {rsl_llr_gather o_job_ready} {rsl_slot_seq i_job_ready}}
  {1350 130 {rsl_sc_engine o_second_pass} {rsl_host i_second_pass}}
  {1350 130 {rsl_slot_seq o_desc_ready} {rsl_host i_desc_ready}}
  {1350 130 {rsl_uci_enc o_pay_req_addr} {rsl_host i_pay_req_addr}}
  {1350 130 {rsl_uci_enc o_uplink_busy} {rsl_host i_uplink_busy}}
  {1400 130 {rsl_llr_gather o_core_job} {rsl_rate_recover i_job}}
  {1400 130 {rsl_llr_gather o_llr_last} {rsl_rate_recover i_llr_last}}
  {1400 130 {rsl_slot_seq o_time} {rsl_result_writer i_time}}
  {1500 130 {rsl_host o_desc} {rsl_slot_seq i_desc}}
  {1500 130 {rsl_host o_desc_index} {rsl_slot_seq i_desc_index}}
  {1500 130 {rsl_host o_pay_data} {rsl_uci_enc i_pay_data}}
  {1500 130 {rsl_host o_pay_error} {rsl_uci_enc i_pay_error}}
  {1500 130 {rsl_rate_recover o_job_ready} {rsl_llr_gather i_core_job_ready}}
  {1500 130 {rsl_slot_seq o_bad_desc} {rsl_host i_bad_desc}}
  {1500 130 {rsl_uci_enc o_done} {rsl_result_writer i_uci_done}}
  {1550 130 {rsl_slot_seq o_count_decode} {rsl_host i_decode_start}}
  {1550 130 {rsl_slot_seq o_count_shared} {rsl_host i_decode_shared}}
  {1600 130 {rsl_llr_gather o_llr} {rsl_rate_recover i_llr}}
  {1600 130 {rsl_rate_recover o_hist_report_valid} {rsl_slot_seq i_hist_report_valid}}
  {1600 130 {rsl_sc_engine o_outcome} {rsl_slot_seq i_outcome}}
  {1750 130 {rsl_host o_rec_ready} {rsl_result_writer i_rec_ready}}
  {1750 130 {rsl_sc_engine o_mother_release} {rsl_rate_recover i_release}}
  {1850 130 {rsl_sc_engine o_tables_release} {rsl_code_construct i_tables_release}}
}

# Synthesis gives the design as an object, the timers give a name
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

set unit_input_delays [dict create]
set unit_output_delays [dict create]
foreach signal $unit_signals {
  set sinks [lassign $signal arrival wire source]
  lassign $source unit port
  if {$unit eq $design} {
    dict set unit_output_delays $port [expr {$clock_period - $arrival}]
  }
  foreach sink $sinks {
    lassign $sink unit port
    if {$unit eq $design} {
      dict set unit_input_delays $port [expr {$arrival + $wire}]
    }
  }
}

# Ports grouped by their maximum delay, so that each port gets one
proc port_groups {ports budgets default} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    set delay $default
    if {[dict exists $budgets $name]} {
      set delay [dict get $budgets $name]
    }
    dict lappend groups $delay $port
  }
  return $groups
}

dict for {delay ports} [port_groups $non_clock_inputs $unit_input_delays $input_delay_max] {
  set_input_delay -clock port_clk -max $delay $ports
}
set_input_delay -clock port_clk -min $input_delay_min $non_clock_inputs
dict for {delay ports} [port_groups [all_outputs] $unit_output_delays $output_delay_max] {
  set_output_delay -clock port_clk -max $delay $ports
}
set_output_delay -clock port_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2 [all_outputs]
