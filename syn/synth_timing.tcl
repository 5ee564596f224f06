# Pre-placement timing and size of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_2_yosys.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt
set block [ord::get_db_block]

# Size
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  incr cell_count
  if { [[$inst getMaster] isBlock] } {
    incr macro_count
  }
}

# Worst slacks
# Setup is judged at the slow corner and hold at the fast one. Clocks are
# still ideal and nets carry no wire load, so these are early figures.
set setup_wc [sta::worst_slack -max -corner WC]
set setup_bc [sta::worst_slack -max -corner BC]
set hold_bc [sta::worst_slack -min -corner BC]
set hold_wc [sta::worst_slack -min -corner WC]

set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "cells $cell_count"
puts $out "macros $macro_count"
puts $out [format "worst setup slack WC %.1f ps" $setup_wc]
puts $out [format "worst setup slack BC %.1f ps" $setup_bc]
puts $out [format "worst hold slack BC %.1f ps" $hold_bc]
puts $out [format "worst hold slack WC %.1f ps" $hold_wc]
close $out

# Paths
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout input_pin} -digits 1 >> $report
report_checks -path_delay min -scenes BC -group_path_count 3 -endpoint_path_count 1 \
  -digits 1 >> $report
report_design_area >> $report
