# Pre-placement timing and size of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_2_yosys.sdc

set report $::env(REPORTS_DIR)/synth_timing.rpt

# Reset
# The synchronized reset is one unbuffered net to every flop until placement,
# so the few paths that also use it as data (ready outputs held low in reset)
# show tens of nanoseconds here. We report the worst of them on its own and
# leave them to the placed design, where the net is buffered.
set reset_flops [get_cells -quiet {u_reset_sync.*}]
set reset_worst {}
if {[llength $reset_flops] > 0} {
  foreach path [find_timing_paths -path_delay max -from $reset_flops -group_path_count 1 -scenes WC] {
    set reset_worst [format "unbuffered reset to %s %.1f ps" \
      [get_full_name [get_property $path endpoint]] [get_property $path slack]]
  }
  set_false_path -from $reset_flops
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Size per unit
# Units keep their boundaries through synthesis, so an instance name starts
# with the path of its unit, one slash per kept level. Each unit row counts
# everything below it, and the kept blocks inside it follow indented.
proc fl_add_cell { table key cells flops macros area } {
  upvar $table units
  if { ![dict exists $units $key] } {
    dict set units $key {0 0 0 0.0}
  }
  dict set units $key [lmap sum [dict get $units $key] count [list $cells $flops $macros $area] {
    expr { $sum + $count }
  }]
}

set units {}
set total {0 0 0 0.0}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set counts [list 1 [$master isSequential] [$master isBlock] \
    [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]]
  set total [lmap sum $total count $counts { expr { $sum + $count } }]
  set path [lrange [split [string map {\\ {}} [$inst getName]] /] 0 end-1]
  if { [llength $path] == 0 } {
    fl_add_cell units "(top)" {*}$counts
  } else {
    fl_add_cell units [lindex $path 0] {*}$counts
  }
  if { [llength $path] > 1 } {
    fl_add_cell units [join [lrange $path 0 1] /] {*}$counts
  }
}

# Worst slacks
# Setup is judged at the slow corner and hold at the fast one. Clocks are
# still ideal and nets carry no wire load, so these are early figures.
set setup_wc [sta::worst_slack -max -corner WC]
set setup_bc [sta::worst_slack -max -corner BC]
set hold_bc [sta::worst_slack -min -corner BC]
set hold_wc [sta::worst_slack -min -corner WC]

# A unit run times its ports against the budgets of the port table, so we
# also give the worst path between the unit's own flops.
set flop_wc "none"
foreach path [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -scenes WC] {
  set flop_wc [format "%.1f ps" [get_property $path slack]]
}

set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "cells [lindex $total 0]"
puts $out "flops [lindex $total 1]"
puts $out "macros [lindex $total 2]"
puts $out [format "worst setup slack WC %.1f ps" $setup_wc]
puts $out [format "worst setup slack BC %.1f ps" $setup_bc]
puts $out [format "worst hold slack BC %.1f ps" $hold_bc]
puts $out [format "worst hold slack WC %.1f ps" $hold_wc]
puts $out "worst setup slack WC between flops $flop_wc"
puts $out $reset_worst

# Unit table
puts $out ""
puts $out [format "%-48s %9s %8s %7s %12s" unit cells flops macros area_um2]
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] cells flops macros area
  set name [regsub {^[^/]+/} $unit "  "]
  puts $out [format "%-48s %9d %8d %7d %12.1f" $name $cells $flops $macros $area]
}
lassign $total cells flops macros area
puts $out [format "%-48s %9d %8d %7d %12.1f" total $cells $flops $macros $area]

# Ten worst setup paths
# A wide bus would fill the list with one path, so bit indices are folded and
# each start and end pair is listed once.
puts $out ""
puts $out [format "%9s  %s -> %s" slack_ps startpoint endpoint]
set listed {}
foreach path [find_timing_paths -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -sort_by_slack -scenes WC] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set key [regsub -all {\[[0-9]+\]} "$start $end" {[]}]
  if { [llength $listed] < 10 && [lsearch -exact $listed $key] < 0 } {
    lappend listed $key
    puts $out [format "%9.1f  %s -> %s" [get_property $path slack] $start $end]
  }
}
close $out

# Paths in full
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout input_pin} -digits 1 >> $report
report_checks -path_delay min -scenes BC -group_path_count 3 -endpoint_path_count 1 \
  -digits 1 >> $report
report_design_area >> $report
