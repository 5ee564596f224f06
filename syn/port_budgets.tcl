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
# Each path between two runs keeps the allowance for the wires and buffers of
# the level above. The rest of its slack is shared by the two sides in
# proportion to their delays. A top-level port keeps its own delay, so on a
# path from or to one the unit side gets all the slack left. A port with no
# timed path across it keeps the default.
set period [get_property [get_clocks clk_i] period]
set allowance 250.0
set default_delay 500.0

proc fl_time { value } {
  if { ![string is double -strict $value] || abs($value) > 1e6 } {
    return ""
  }
  return $value
}

# Worst path across one port pin of an instance: the delay from the launch
# to the port, the delay from the port to the capture (setup included), the
# slack, whether either end is a top-level port, and the port pins of other
# instances on the same net.
proc fl_port_path { instance pin } {
  set prefix "$instance/"
  set length [string length $prefix]
  set is_input [expr { [get_property $pin direction] == "input" }]
  set driver ""
  set driver_is_port 0
  set worst_slack ""
  set worst_is_port 0
  set crossed {}
  set pins [$pin connected_pin_iterator]
  while { [$pins has_next] } {
    set other [$pins next]
    set name [get_full_name $other]
    if { [get_property $other is_hierarchical] } {
      lappend crossed $name
      continue
    }
    set is_port [get_property $other is_port]
    set direction [get_property $other direction]
    if { $is_port ? $direction == "input" : $direction == "output" } {
      set driver $other
      set driver_is_port $is_port
      continue
    }
    set inside [expr { !$is_port && [string equal -length $length $prefix $name] }]
    if { $inside != $is_input } {
      continue
    }
    set slack [fl_time [get_property $other slack_max]]
    if { $slack != "" && ($worst_slack == "" || $slack < $worst_slack) } {
      set worst_slack $slack
      set worst_is_port $is_port
    }
  }
  $pins finish
  if { $driver == "" || $worst_slack == "" } {
    return {}
  }
  set arrivals {}
  foreach edge {rise fall} {
    set arrival [fl_time [get_property $driver arrival_max_$edge]]
    if { $arrival != "" } {
      lappend arrivals $arrival
    }
  }
  if { [llength $arrivals] == 0 } {
    return {}
  }
  set before [tcl::mathfunc::max {*}$arrivals]
  set after [expr { $::period - $before - $worst_slack }]
  return [list $before $after $worst_slack $driver_is_port $worst_is_port $crossed]
}

proc fl_split { before after slack fixed_before fixed_after } {
  set spare [expr { $slack - $::allowance }]
  set total [expr { $before + $after }]
  if { $fixed_before || $total <= 0 } {
    return [list $before [expr { $after + $spare }]]
  } elseif { $fixed_after } {
    return [list [expr { $before + $spare }] $after]
  }
  return [list [expr { $before + $spare * $before / $total }] \
    [expr { $after + $spare * $after / $total }]]
}

# Run top instances
set tops $::env(FL_BUDGET_TOPS)
set instances {}
foreach module_instance [[ord::get_db_block] getModInsts] {
  set top [lindex [split [[$module_instance getMaster] getName] "\$"] 0]
  if { [lsearch -exact $tops $top] >= 0 } {
    lappend instances [list $top [$module_instance getHierarchicalName]]
  }
}

# Budgets by port
# An entry holds the direction, the bit names seen over every instance, the
# largest delay of its bits and the worst path behind that delay.
set budgets {}
set port_of_pin {}
set crossings {}
foreach entry $instances {
  lassign $entry top escaped
  set instance [sta::find_instance $escaped]
  set instance_name [get_full_name $instance]
  set pins [$instance pin_iterator]
  while { [$pins has_next] } {
    set pin [$pins next]
    set bit [get_name [$pin port]]
    set port [regsub {\[[0-9]+\]$} $bit {}]
    if { $port == "clk_i" } {
      continue
    }
    set direction [get_property $pin direction]
    set key [list $top $port]
    if { ![dict exists $budgets $key] } {
      dict set budgets $key [dict create direction $direction bits {} delay "" path {}]
    }
    set bits [dict get $budgets $key bits]
    if { [lsearch -exact $bits $bit] < 0 } {
      dict set budgets $key bits [lappend bits $bit]
    }
    set pin_name [get_full_name $pin]
    dict set port_of_pin $pin_name $key

    set path [fl_port_path $instance_name $pin]
    if { $path == {} } {
      continue
    }
    lassign $path before after slack fixed_before fixed_after crossed
    lassign [fl_split $before $after $slack $fixed_before $fixed_after] budget_before budget_after
    if { $direction == "input" } {
      set delay [expr { $period - $budget_after }]
    } else {
      set delay [expr { $period - $budget_before }]
      dict set crossings $pin_name $crossed
    }
    set delay [expr { ceil($delay * 10) / 10.0 }]
    set old [dict get $budgets $key delay]
    if { $old == "" || $delay > $old } {
      dict set budgets $key delay $delay
      dict set budgets $key path [list $pin_name $slack $before $after $budget_before $budget_after]
    }
  }
  $pins finish
}

proc fl_delay { key } {
  set delay [dict get $::budgets $key delay]
  if { $delay == "" } {
    return $::default_delay
  }
  return $delay
}

# Check
# On every net from an output of one run to an input of another, the time
# that the two runs may take inside must leave the allowance free.
set checked 0
set failures {}
dict for {pin_name crossed} $crossings {
  set driver_key [dict get $port_of_pin $pin_name]
  foreach other $crossed {
    if { ![dict exists $port_of_pin $other] } {
      continue
    }
    set load_key [dict get $port_of_pin $other]
    if { [dict get $budgets $load_key direction] != "input" } {
      continue
    }
    if { [dict get $budgets $load_key delay] == "" } {
      continue
    }
    incr checked
    set inside [expr { 2 * $period - [fl_delay $driver_key] - [fl_delay $load_key] }]
    if { $inside + $allowance > $period + 0.05 } {
      lappend failures [format "%s -> %s: %.1f ps inside the two runs" $pin_name $other $inside]
    }
  }
}

# Table
set keys [lsort -index 0 [lsort -index 1 [dict keys $budgets]]]
set table_name $::env(FL_PORT_BUDGETS)
set table [open $table_name.tmp w]
puts $table "# Generated by syn/port_budgets.tcl in make synth from the variant F netlist. Do not edit."
puts $table "# Maximum port delays (ps) for the layout runs, $allowance ps kept for top-level wires."
puts $table "# A path is the worst one across the port: slack, delay before and after the port."
puts $table [format "# %-22s %-32s %-6s %5s %8s %8s %8s %8s" top port dir bits delay slack before after]
foreach key $keys {
  set entry [dict get $budgets $key]
  set direction [expr { [dict get $entry direction] == "input" ? "in" : "out" }]
  set path [dict get $entry path]
  if { $path == {} } {
    set figures [format "%8s %8s %8s" - - -]
  } else {
    lassign $path pin_name slack before after
    set figures [format "%8.1f %8.1f %8.1f" $slack $before $after]
  }
  puts $table [format "%-24s %-32s %-6s %5d %8.1f %s" {*}$key $direction \
    [llength [dict get $entry bits]] [fl_delay $key] $figures]
}
close $table

# Summary
set timed 0
set worst {}
foreach key $keys {
  set path [dict get $budgets $key path]
  if { $path != {} } {
    incr timed
    lappend worst [concat $key $path]
  }
}
puts [format "port budgets: %d ports of %d run instances, %d with a timed path" \
  [llength $keys] [llength $instances] $timed]
puts [format "%9s %9s %9s %9s %9s  %s" slack before after budget budget port]
foreach row [lrange [lsort -real -index 3 $worst] 0 19] {
  lassign $row top port pin_name slack before after budget_before budget_after
  puts [format "%9.1f %9.1f %9.1f %9.1f %9.1f  %s %s (%s)" $slack $before $after \
    $budget_before $budget_after $top $port $pin_name]
}
puts "port budgets: $checked port pairs checked"
if { [llength $failures] > 0 } {
  puts [join [lrange $failures 0 49] "\n"]
  file delete $table_name.tmp
  error "port budgets: [llength $failures] port pairs leave less than the allowance"
}
file rename -force $table_name.tmp $table_name
