# Synthesis with gatesyn, driven by the Makefile's synth target.
# Inputs come from the environment: SYNTH_TOP, SYNTH_FILES (a file list),
# SYNTH_SDC, SYNTH_LIBS (macros last), SYNTH_OUT and SYNTH_JOBS, and
# optionally SYNTH_PARAMS (name=value words), SYNTH_KEEP (module names),
# SYNTH_TREES and SYNTH_EQUIV.

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set_thread_count $::env(SYNTH_JOBS)

# File list, with nested -f lists and comments
proc read_file_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*|#.*} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)} $line -> nested]} {
      lappend files {*}[read_file_list $nested]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Libraries, standard cells first since the first sets the units
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_design_rules -same_polarity
set_reset_inputs i_rst_n

# Units kept as modules of their own, for the area report by module
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}
set parameters {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach word $::env(SYNTH_PARAMS) {
    lappend parameters -parameter $word
  }
}
read_rtl -top $top -ignore_assertions {*}$parameters {*}[read_file_list $::env(SYNTH_FILES)]
link_design $top
read_sdc -read_dir [file dirname $::env(SYNTH_SDC)] $::env(SYNTH_SDC)

# Reference and stages for the equivalence check
set stages {}
if {[info exists ::env(SYNTH_EQUIV)] && $::env(SYNTH_EQUIV) eq "1"} {
  write_reference -findings $out/ref.found $out/ref.v
  set stages [list -stages $out/stages]
}

# Buffer trees for nets with many register loads, the reset among them, where
# SYNTH_TREES gives the load count from which a tree is built
if {[info exists ::env(SYNTH_TREES)] && $::env(SYNTH_TREES) ne ""} {
  set_layout_estimate -figures [list pin_trees $::env(SYNTH_TREES)]
}

synthesize -effort medium {*}$stages

write_verilog $out/$top.v
report_checks -path_delay max -group_path_count 20 -format end > $out/endpoints.rpt
report_checks -path_delay max -group_path_count 5 > $out/timing.rpt
report_cell_usage > $out/cells.rpt

# Worst path from each input and to each output, by port name, for the
# budgets of the paths between units
close [open $out/ports.rpt w]
foreach {direction ports} [list from [all_inputs] to [all_outputs]] {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    dict lappend groups $name $port
  }
  foreach name [lsort [dict keys $groups]] {
    if {$name ne "i_clk"} {
      report_checks -$direction [dict get $groups $name] -format end >> $out/ports.rpt
    }
  }
}
report_results > $out/results.rpt

# Summary from the results report
set handle [open $out/results.rpt]
set results [read $handle]
close $handle
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^registers (\d+)} $results -> registers
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells $cells, of them $registers registers"
puts $summary "worst setup slack [format %.1f [worst_slack -max]] ps at the slow corner, clock 2604 ps"
close $summary
