# Sign-off figures of one routed layout run

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr_report: $spef is missing"
}
set_propagated_clock [all_clocks]
read_spef $spef

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and area
# Fill, tap and other physical-only cells are left out, macros are counted.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [is_physical_only_master $master] } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

# Unrouted nets
# A signal or clock net with two or more pins must carry a wire.
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { [llength $unrouted_names] < 10 } {
      lappend unrouted_names [$net getName]
    }
  }
}

# Timing at both corners
set out [open $::env(REPORTS_DIR)/pnr_signoff.rpt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
foreach corner {WC BC} {
  puts $out [format "setup_wns_%s_ps %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $out [format "hold_wns_%s_ps %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "hold_violations [sta::endpoint_violation_count min]"
puts $out "max_slew_violations [sta::max_slew_violation_count]"
puts $out "max_cap_violations [sta::max_capacitance_violation_count]"
puts $out "unrouted_nets $unrouted"
foreach name $unrouted_names {
  puts $out "unrouted $name"
}
close $out

# Worst paths in full
set paths $::env(REPORTS_DIR)/pnr_paths.rpt
report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout input_pin} -digits 1 > $paths
report_checks -path_delay min -scenes BC -group_path_count 3 -endpoint_path_count 1 \
  -digits 1 >> $paths
