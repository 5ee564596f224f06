# Port budgets of the layout run tops from the whole-block netlist

source $::env(SCRIPTS_DIR)/load.tcl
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
# whichever path is worst at each pin.
set period [get_property [get_clocks clk_i] period]
set allowance 100.0
set derate 1.10
set default_delay 500
set buffer_cell BUFx2_ASAP7_75t_R
set output_load 4
set sizes $::env(FL_SIZES)
set tops $::env(FL_BUDGET_TOPS)
set start_time [clock seconds]
fconfigure stdout -buffering line

proc fl_time { value } {
  if { ![string is double -strict $value] || abs($value) > 1e6 } {
    return ""
  }
  return $value
}

proc fl_pin { name } {
  set pin [sta::find_pin [regsub {^port:} $name {}]]
  if { $pin == "NULL" || $pin == "" } {
    error "port budgets: no pin $name in the flat netlist"
  }
  return $pin
}

# Bits and crossing nets from port_budget_bits.tcl
set run_names {}
set bits {}
set nets {}
set file [open $::env(FL_BUDGET_BITS) r]
while { [gets $file line] >= 0 } {
  switch -- [lindex $line 0] {
    run { dict set run_names [lindex $line 1] 1 }
    bit { lappend bits [lrange $line 1 end] }
    net { lappend nets [lrange $line 1 end] }
    default { error "port budgets: unparsed line in $::env(FL_BUDGET_BITS): $line" }
  }
}
close $file

source [file join [file dirname [info script]] port_budget_runs.tcl]

# Boundary buffers
# A run sees a BUFx2 driving each of its inputs, so every receiving run of
# a crossing net gets a BUFx2 in front of its loads, and the allowance goes
# on the arc into that buffer. Top ports among the loads take the allowance
# directly. The driving net gets the 4 fF that a run output drives. The buffers are made with the network edit commands, because
# insert_buffer crashes on this netlist (dbBlock::makeNewName).
set buffer_of {}
set arcs {}
set buffer_count 0
foreach net $nets {
  lassign $net driver_name groups ports
  set driver [fl_pin $driver_name]
  if { [get_property $driver is_port] } {
    set driver_net [[$driver term] net]
  } else {
    set driver_net [get_nets -of_objects $driver]
  }
  if { $driver_net == "" || $driver_net == "NULL" } {
    error "port budgets: no net on $driver_name"
  }
  set targets {}
  dict for {run loads} $groups {
    set name "fl_boundary_buffer_$buffer_count"
    make_instance $name $buffer_cell
    set buffer_net [make_net "${name}_net"]
    connect_pin $driver_net $name/A
    connect_pin $buffer_net $name/Y
    foreach load $loads {
      set pin [fl_pin $load]
      sta::disconnect_pin_cmd $pin
      connect_pin $buffer_net $load
    }
    set input [fl_pin $name/A]
    foreach load $loads {
      dict set buffer_of $load $input
    }
    lappend targets $input
    incr buffer_count
  }
  foreach port $ports {
    lappend targets [fl_pin $port]
  }
  if { ![get_property $driver is_port] } {
    set_load $output_load $driver_net
  }
  lappend arcs [list $driver $targets]
}
puts [format "port budgets: %d crossing nets, %d boundary buffers, %d s" [llength $arcs] $buffer_count \
  [expr { [clock seconds] - $start_time }]]

# Allowance and derate
# The annotation needs the timing graph, which the first report builds.
# Setup is timed at the WC corner only, so only WC gets the allowance.
report_wns
# We annotate the wire edges ourselves in one pass over each driver's
# fanout, because set_assigned_delay searches the fanout again for every
# load and did not finish on nets with thousands of loads.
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
# An output bit is read at its driver, whose slack is the worst over every
# load of its net. An input bit is read at the boundary buffers in front of
# its loads inside the instance, which is where the run's own input port
# sits. Each bit takes the latest P over the instances of its top.
set points {}
foreach bit $bits {
  lassign $bit top name direction driver_name inside
  if { [lsearch -exact $tops $top] < 0 } {
    continue
  }
  set key [list $top $name]
  if { ![dict exists $points $key] } {
    dict set points $key [list $direction "" ""]
  }
  if { $driver_name == "" } {
    continue
  }
  set pins {}
  if { $direction == "input" } {
    foreach load $inside {
      if { [dict exists $buffer_of $load] } {
        dict set pins [dict get $buffer_of $load] 1
      } else {
        dict set pins [fl_pin $load] 1
      }
    }
  } else {
    dict set pins [fl_pin $driver_name] 1
  }
  set arrival ""
  set slack ""
  foreach pin [dict keys $pins] {
    set pin_arrival [fl_arrival $pin]
    set pin_slack [fl_time [get_property $pin slack_max]]
    if { $pin_arrival == "" || $pin_slack == "" } {
      continue
    }
    if { $arrival == "" || $pin_arrival > $arrival } {
      set arrival $pin_arrival
    }
    if { $slack == "" || $pin_slack < $slack } {
      set slack $pin_slack
    }
  }
  if { $arrival == "" } {
    continue
  }
  set point [expr { $arrival + $slack / 2.0 }]
  lassign [dict get $points $key] direction latest least
  if { $latest == "" || $point > $latest } {
    set latest $point
  }
  if { $least == "" || $slack < $least } {
    set least $slack
  }
  dict set points $key [list $direction $latest $least]
}

# Delays are rounded up to 1 ps, which never gives a run more time than its
# time point allows.
proc fl_delay { direction point } {
  if { $point == "" } {
    return $::default_delay
  }
  if { $direction == "input" } {
    return [expr { int(ceil($point - 1e-6)) }]
  }
  return [expr { int(ceil($::period - $point - 1e-6)) }]
}

# Rows
# Consecutive bits of one port with the same delay share a row.
set ports {}
dict for {key figures} $points {
  lassign $key top name
  lassign $figures direction point slack
  set index -1
  set port $name
  regexp {^(.*)\[([0-9]+)\]$} $name -> port index
  dict lappend ports [list $top $port] [list $index [fl_delay $direction $point] $slack $direction]
}
set rows {}
set timed 0
foreach key [lsort -index 0 [lsort -index 1 [dict keys $ports]]] {
  lassign $key top port
  set run {}
  foreach bit [concat [lsort -integer -index 0 [dict get $ports $key]] {{{} {} {} {}}}] {
    lassign $bit index delay slack direction
    lassign $run low high run_delay run_slack run_direction
    if { $run != {} && $index == $high + 1 && $delay == $run_delay && ($slack == "") == ($run_slack == "") } {
      set high $index
      if { $slack != "" && $slack < $run_slack } {
        set run_slack $slack
      }
      set run [list $low $high $run_delay $run_slack $run_direction]
      continue
    }
    if { $run != {} } {
      set name [expr { $low < 0 ? $port : ($low == $high ? "$port\[$low\]" : "$port\[$high:$low\]") }]
      set shown [expr { $run_slack == "" ? "-" : [format %.1f $run_slack] }]
      lappend rows [list $sizes $top $name [expr { $run_direction == "input" ? "in" : "out" }] $run_delay $shown]
      if { $run_slack != "" } {
        incr timed
      }
    }
    set run [list $index $index $delay $slack $direction]
  }
}

# Table
set table_name $::env(FL_PORT_BUDGETS)
set table [open $table_name.tmp w]
puts $table "# Generated by syn/port_budgets.tcl from the variant F netlist at $sizes sizes\
  (make synth[expr { $sizes == "full" ? "" : " SYN_SIZES=$sizes" }]). Do not edit."
puts $table [format "# Maximum port delays (ps) for the layout runs: %.0f ps allowance per arc between runs into a\
  %s in front of the loads of each receiving run, %.0f fF on each driver, late cell delays derated by %.2f,\
  time point P = A + S/2 per bit and the latest over the instances of a top, input delay P, output delay\
  period - P, rounded up to 1 ps. Slack is the least over the bits of a row." $allowance $buffer_cell\
  $output_load $derate]
puts $table [format "# %-7s %-24s %-36s %-4s %6s %8s" sizes top port dir delay slack]
foreach row $rows {
  puts $table [format "%-9s %-24s %-36s %-4s %6d %8s" {*}$row]
}
close $table
file rename -force $table_name.tmp $table_name
puts [format "port budgets: %d rows of %s sizes for %d port bits, %d rows with a timed path, %d s" \
  [llength $rows] $sizes [dict size $points] $timed [expr { [clock seconds] - $start_time }]]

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
