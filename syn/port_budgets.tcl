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
# the level above. The rest of its slack is split evenly between the two
# sides, because the port buffers, drive and load that layout adds cost
# about the same on a short side as on a long one. A top-level port keeps its
# own delay, so on a path from or to one the unit side gets all the slack
# left. A port with no timed path across it keeps the default.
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
  if { $fixed_before } {
    return [list $before [expr { $after + $spare }]]
  } elseif { $fixed_after } {
    return [list [expr { $before + $spare }] $after]
  }
  return [list [expr { $before + $spare / 2 }] [expr { $after + $spare / 2 }]]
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

# Paths by port
# An entry keeps the longest delays before and after the port over its bits
# and over every instance of its top, and the bit with the least slack.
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
    set key [list $top $port]
    if { ![dict exists $budgets $key] } {
      dict set budgets $key [dict create direction [get_property $pin direction] bits {} \
        before "" after "" fixed_before 0 fixed_after 0 worst {} delay ""]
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
    if { [dict get $budgets $key direction] == "output" } {
      dict set crossings $pin_name $crossed
    }
    set entry [dict get $budgets $key]
    foreach field {before after} {
      set value [set $field]
      if { [dict get $entry $field] == "" || $value > [dict get $entry $field] } {
        dict set entry $field $value
      }
    }
    dict set entry fixed_before [expr { [dict get $entry fixed_before] || $fixed_before }]
    dict set entry fixed_after [expr { [dict get $entry fixed_after] || $fixed_after }]
    set worst [dict get $entry worst]
    if { $worst == {} || $slack < [lindex $worst 1] } {
      dict set entry worst [list $pin_name $slack $before $after]
    }
    dict set budgets $key $entry
  }
  $pins finish
}

# Groups
# Ports joined by a net from an output of one run to an input of another
# form a group, which is folded into one path with the longest delays before
# and after the port over all its bits. Every port of a group then gets its
# side of the same split, so one pair of budgets per bus holds for every bit
# and every net between the buses.
set group_of {}
proc fl_group { key } {
  while { [dict exists $::group_of $key] } {
    set key [dict get $::group_of $key]
  }
  return $key
}

dict for {pin_name crossed} $crossings {
  set driver_group [fl_group [dict get $port_of_pin $pin_name]]
  foreach other $crossed {
    if { ![dict exists $port_of_pin $other] } {
      continue
    }
    set load_key [dict get $port_of_pin $other]
    if { [dict get $budgets $load_key direction] != "input" || [dict get $budgets $load_key worst] == {} } {
      continue
    }
    set load_group [fl_group $load_key]
    if { $load_group != $driver_group } {
      dict set group_of $load_group $driver_group
    }
  }
}

set groups {}
dict for {key entry} $budgets {
  if { [dict get $entry worst] == {} } {
    continue
  }
  set group [fl_group $key]
  if { ![dict exists $groups $group] } {
    dict set groups $group [dict create before 0.0 after 0.0 fixed_before 0 fixed_after 0]
  }
  set fold [dict get $groups $group]
  foreach field {before after} {
    dict set fold $field [expr { max([dict get $fold $field], [dict get $entry $field]) }]
  }
  foreach field {fixed_before fixed_after} {
    dict set fold $field [expr { [dict get $fold $field] || [dict get $entry $field] }]
  }
  dict set groups $group $fold
}

# Budgets
foreach key [dict keys $budgets] {
  set entry [dict get $budgets $key]
  if { [dict get $entry worst] == {} } {
    continue
  }
  set fold [dict get $groups [fl_group $key]]
  set before [dict get $fold before]
  set after [dict get $fold after]
  set slack [expr { $period - $before - $after }]
  lassign [fl_split $before $after $slack [dict get $fold fixed_before] \
    [dict get $fold fixed_after]] budget_before budget_after
  if { [dict get $entry direction] == "input" } {
    set delay [expr { $period - $budget_after }]
  } else {
    set delay [expr { $period - $budget_before }]
  }
  dict set entry slack $slack
  dict set entry group_before $before
  dict set entry group_after $after
  dict set entry budget_before $budget_before
  dict set entry budget_after $budget_after
  dict set entry delay [expr { ceil($delay * 10) / 10.0 }]
  dict set budgets $key $entry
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
puts $table "# Maximum port delays (ps) for the layout runs, with [format %.0f $allowance] ps of each path kept for top-level wires."
puts $table "# Slack, before and after give the folded path of the port's group, whose two budgets add up to the cycle less the allowance."
puts $table [format "# %-22s %-32s %-4s %5s %8s %8s %8s %8s" top port dir bits delay slack before after]
foreach key $keys {
  set entry [dict get $budgets $key]
  set direction [expr { [dict get $entry direction] == "input" ? "in" : "out" }]
  if { [dict get $entry worst] == {} } {
    set figures [format "%8s %8s %8s" - - -]
  } else {
    set figures [format "%8.1f %8.1f %8.1f" [dict get $entry slack] [dict get $entry group_before] \
      [dict get $entry group_after]]
  }
  puts $table [format "%-24s %-32s %-4s %5d %8.1f %s" {*}$key $direction \
    [llength [dict get $entry bits]] [fl_delay $key] $figures]
}
close $table

# Summary
set timed {}
set short 0
foreach key $keys {
  set entry [dict get $budgets $key]
  if { [dict get $entry worst] != {} } {
    lappend timed [concat $key [dict get $entry worst] [dict get $entry budget_before] \
      [dict get $entry budget_after]]
    if { [dict get $entry slack] < $allowance } {
      incr short
    }
  }
}
puts [format "port budgets: %d ports of %d run instances, %d with a timed path, %d below the allowance" \
  [llength $keys] [llength $instances] [llength $timed] $short]
puts "worst bit of each port: slack, delay before and after it, and the budgets of its group"
puts [format "%9s %9s %9s %9s %9s  %s" slack before after budget budget port]
foreach row [lrange [lsort -real -index 3 $timed] 0 29] {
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
