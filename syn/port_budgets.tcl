# Port budgets of the layout run tops from the whole-block netlist

source $::env(SCRIPTS_DIR)/load.tcl

# The flat database has lost the unit boundaries, so we link the netlist
# again with its hierarchy to reach the port pins of every kept module.
set ::env(OPENROAD_HIERARCHICAL) 1
load_design 1_2_yosys.v 1_2_yosys.sdc

set reset_flops [get_cells -quiet {u_reset_sync.*}]
if { [llength $reset_flops] > 0 } {
  set_false_path -from $reset_flops
}

# Budget rule
# We time the whole block with an allowance on every net arc from one run
# to another (the top level is a run too) and with late data cell delays
# derated, so that each run keeps a margin in proportion to its own delay.
# Every boundary bit then gets the time point P = A + S/2 from its arrival
# and slack. Along any arc the later pin's P exceeds the earlier one's by at
# least the derated delay between them, so budgets built from P add up
# whichever path is worst at each pin. A bus takes its latest P.
set period [get_property [get_clocks clk_i] period]
set allowance 100.0
set derate 1.10
set default_delay 500.0
set start_time [clock seconds]
fconfigure stdout -buffering line

proc fl_time { value } {
  if { ![string is double -strict $value] || abs($value) > 1e6 } {
    return ""
  }
  return $value
}

# Run top instances
set tops $::env(FL_BUDGET_TOPS)
set instances {}
set run_names {}
foreach module_instance [[ord::get_db_block] getModInsts] {
  set top [lindex [split [[$module_instance getMaster] getName] "\$"] 0]
  if { [lsearch -exact $tops $top] >= 0 } {
    set instance [sta::find_instance [$module_instance getHierarchicalName]]
    set name [get_full_name $instance]
    lappend instances [list $top $name $instance]
    dict set run_names $name 1
  }
}

# Innermost run around a leaf pin, "" for the top level
set run_of_cell {}
proc fl_run { pin_name } {
  set cell [string range $pin_name 0 [expr { [string last "/" $pin_name] - 1 }]]
  if { [dict exists $::run_of_cell $cell] } {
    return [dict get $::run_of_cell $cell]
  }
  set scope $cell
  set run ""
  while { [set cut [string last "/" $scope]] > 0 } {
    set scope [string range $scope 0 [expr { $cut - 1 }]]
    if { [dict exists $::run_names $scope] } {
      set run $scope
      break
    }
  }
  dict set ::run_of_cell $cell $run
  return $run
}

# Boundary bits and crossing arcs
# A bit keeps its driver, or for an input the loads inside its instance.
# Each flat net is visited once for its arcs.
set budgets {}
set bits {}
set arcs {}
set nets_seen {}
foreach entry $instances {
  lassign $entry top instance_name instance
  set prefix "$instance_name/"
  set iterator [$instance pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    set port [regsub {\[[0-9]+\]$} [get_name [$pin port]] {}]
    if { $port == "clk_i" } {
      continue
    }
    set key [list $top $port]
    set direction [get_property $pin direction]
    if { ![dict exists $budgets $key] } {
      dict set budgets $key [dict create direction $direction names {} point "" slack "" bit "" early ""]
    }
    dict set budgets $key names [get_name [$pin port]] 1
    set driver ""
    set loads {}
    set others [$pin connected_pin_iterator]
    while { [$others has_next] } {
      set other [$others next]
      if { [get_property $other is_hierarchical] } {
        continue
      }
      set is_port [get_property $other is_port]
      set other_direction [get_property $other direction]
      if { $is_port ? $other_direction == "input" : $other_direction == "output" } {
        set driver $other
      } else {
        lappend loads $other
      }
    }
    $others finish
    if { $driver == "" } {
      continue
    }
    set driver_name [get_full_name $driver]
    if { $direction == "input" } {
      set inside {}
      foreach load $loads {
        if { [string first $prefix [get_full_name $load]] == 0 } {
          lappend inside $load
        }
      }
      lappend bits [list $key $driver $inside [get_full_name $pin]]
    } else {
      lappend bits [list $key $driver {} [get_full_name $pin]]
    }
    if { [dict exists $nets_seen $driver_name] } {
      continue
    }
    dict set nets_seen $driver_name 1
    set driver_run [expr { [get_property $driver is_port] ? "" : [fl_run $driver_name] }]
    set crossing {}
    foreach load $loads {
      set load_run [expr { [get_property $load is_port] ? "" : [fl_run [get_full_name $load]] }]
      if { $load_run != $driver_run } {
        lappend crossing $load
      }
    }
    if { [llength $crossing] > 0 } {
      lappend arcs [list $driver $crossing]
    }
  }
  $iterator finish
}

# Allowance and derate
# The annotation needs the timing graph, which the first report builds.
# Setup is timed at the WC corner only, so only WC gets the allowance.
puts [format "port budgets: %d driver pins with loads in other runs, %d s" [llength $arcs] \
  [expr { [clock seconds] - $start_time }]]
report_wns
# We annotate the wire edges ourselves in one pass over each driver's
# fanout, because set_assigned_delay searches the fanout again for every
# load and did not finish on the unbuffered nets with thousands of loads.
set scene [sta::find_scene WC]
set arc_delay [sta::time_ui_sta $allowance]
foreach arc $arcs {
  lassign $arc driver loads
  set targets {}
  foreach load $loads {
    foreach vertex [$load vertices] {
      dict set targets $vertex 1
    }
  }
  foreach vertex [$driver vertices] {
    set edges [$vertex out_edge_iterator]
    while { [$edges has_next] } {
      set edge [$edges next]
      if { [dict exists $targets [$edge to]] } {
        foreach timing_arc [$edge timing_arcs] {
          sta::set_arc_delay $edge $timing_arc $scene max $arc_delay
        }
      }
    }
    $edges finish
  }
}
set_timing_derate -late -data -cell_delay $derate

# Pin queries between partial updates of the timing took many minutes, so
# the whole block is timed once here before any query.
report_wns
report_tns

proc fl_arrival { pin } {
  set arrivals {}
  foreach edge {rise fall} {
    set arrival [fl_time [get_property $pin arrival_max_$edge]]
    if { $arrival != "" } {
      lappend arrivals $arrival
    }
  }
  if { [llength $arrivals] == 0 } {
    return ""
  }
  return [tcl::mathfunc::max {*}$arrivals]
}

# An allowance that does not show in the arrival times would leave the
# budgets silently too loose, so a sample of the arcs is checked first.
set sampled 0
foreach arc $arcs {
  lassign $arc driver loads
  set load [lindex $loads 0]
  set before [fl_time [get_property $driver arrival_max_rise]]
  set after [fl_time [get_property $load arrival_max_rise]]
  if { $before == "" || $after == "" } {
    continue
  }
  if { abs($after - $before - $allowance) > 0.5 } {
    error "port budgets: [get_full_name $driver] -> [get_full_name $load] adds\
      [format %.1f [expr { $after - $before }]] ps, not the allowance"
  }
  if { [incr sampled] == 50 } {
    break
  }
}
if { $sampled == 0 } {
  error "port budgets: no timed arc between runs to check the allowance on"
}

puts [format "port budgets: whole block timed, %d s" [expr { [clock seconds] - $start_time }]]

# Time points
# An output bit takes its driver, whose slack is the worst over every load
# of its net. An input bit takes the loads inside its instance, whose
# arrival includes the allowance.
foreach bit $bits {
  lassign $bit key driver inside pin_name
  if { [dict get $budgets $key direction] == "input" } {
    set arrival ""
    set slack ""
    foreach load $inside {
      set load_arrival [fl_arrival $load]
      set load_slack [fl_time [get_property $load slack_max]]
      if { $load_arrival == "" || $load_slack == "" } {
        continue
      }
      if { $arrival == "" || $load_arrival > $arrival } {
        set arrival $load_arrival
      }
      if { $slack == "" || $load_slack < $slack } {
        set slack $load_slack
      }
    }
  } else {
    set arrival [fl_arrival $driver]
    set slack [fl_time [get_property $driver slack_max]]
  }
  if { $arrival == "" || $slack == "" } {
    continue
  }
  set point [expr { $arrival + $slack / 2.0 }]
  set entry [dict get $budgets $key]
  if { [dict get $entry point] == "" || $point > [dict get $entry point] } {
    dict set entry point $point
    dict set entry bit $pin_name
  }
  if { [dict get $entry early] == "" || $point < [lindex [dict get $entry early] 0] } {
    dict set entry early [list $point $pin_name]
  }
  if { [dict get $entry slack] == "" || $slack < [dict get $entry slack] } {
    dict set entry slack $slack
  }
  dict set budgets $key $entry
}

proc fl_delay { key } {
  set entry [dict get $::budgets $key]
  set point [dict get $entry point]
  if { $point == "" } {
    return $::default_delay
  }
  if { [dict get $entry direction] == "input" } {
    return [expr { ceil($point * 10) / 10.0 }]
  }
  return [expr { ceil(($::period - $point) * 10) / 10.0 }]
}

# Table
set keys [lsort -index 0 [lsort -index 1 [dict keys $budgets]]]
set table_name $::env(FL_PORT_BUDGETS)
set table [open $table_name.tmp w]
puts $table "# Generated by syn/port_budgets.tcl in make synth from the variant F netlist. Do not edit."
puts $table [format "# Maximum port delays (ps) for the layout runs: %.0f ps allowance per arc between runs,\
  late cell delays derated by %.2f, time point P = A + S/2, input P, output period - P." $allowance $derate]
puts $table "# Point is the latest time point over the bus and its instances, slack the least slack of its bits."
puts $table [format "# %-22s %-32s %-4s %5s %8s %8s %8s" top port dir bits delay point slack]
set timed 0
foreach key $keys {
  set entry [dict get $budgets $key]
  set direction [expr { [dict get $entry direction] == "input" ? "in" : "out" }]
  if { [dict get $entry point] == "" } {
    set figures [format "%8s %8s" - -]
  } else {
    set figures [format "%8.1f %8.1f" [dict get $entry point] [dict get $entry slack]]
    incr timed
  }
  puts $table [format "%-24s %-32s %-4s %5d %8.1f %s" {*}$key $direction \
    [dict size [dict get $entry names]] [fl_delay $key] $figures]
}
close $table
file rename -force $table_name.tmp $table_name
# Spread of each bus, for splitting buses whose early bits pay for late ones
puts "port budgets: latest and earliest time point of each bus"
foreach key $keys {
  set entry [dict get $budgets $key]
  if { [dict get $entry point] != "" } {
    lassign [dict get $entry early] early early_bit
    puts [format "%-24s %-32s %8.1f %s %8.1f %s" {*}$key [dict get $entry point] [dict get $entry bit] \
      $early $early_bit]
  }
}
puts [format "port budgets: %d ports of %d run instances, %d with a timed path, %d s" \
  [llength $keys] [llength $instances] $timed [expr { [clock seconds] - $start_time }]]

# Infeasible paths
# A path with negative slack here cannot meet the allowance and the derate
# whatever the budgets are. The paths are grouped by the runs they pass, and
# each group shows its worst path with its arrival on entering each run.
set paths [find_timing_paths -path_delay max -slack_max 0 -sort_by_slack -scenes WC \
  -group_path_count 10000 -endpoint_path_count 1]
set groups {}
foreach path $paths {
  set runs {}
  set entries {}
  set last "-"
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set run [expr { [get_property $pin is_port] ? "top" : [fl_run [get_full_name $pin]] }]
    if { $run == "" } {
      set run "top"
    }
    if { $run != $last } {
      lappend runs $run
      lappend entries [format "%s@%.1f" $run [get_property $point arrival]]
      set last $run
    }
  }
  if { ![dict exists $groups $runs] } {
    dict set groups $runs [list 0 [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [join $entries " > "]]
  }
  dict set groups $runs [lreplace [dict get $groups $runs] 0 0 [expr { [lindex [dict get $groups $runs] 0] + 1 }]]
}
puts [format "port budgets: %d endpoints with negative slack under the allowance and derate, in %d run sequences" \
  [llength $paths] [dict size $groups]]
dict for {runs figures} $groups {
  lassign $figures count slack start end entries
  puts [format "%9.1f %5d  %s -> %s via %s" $slack $count $start $end $entries]
}
puts "port budgets: [expr { [clock seconds] - $start_time }] s"
