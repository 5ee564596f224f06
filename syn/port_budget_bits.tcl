# Boundary bits and crossing nets of the layout run tops, for port_budgets.tcl

source $::env(SCRIPTS_DIR)/load.tcl

# The flat database has lost the unit boundaries, so we link the netlist
# again with its hierarchy to reach the port pins of every kept module. The
# timing itself runs on the flat netlist in port_budgets.tcl, because
# insert_buffer crashes on the hierarchical database. Leaf pins have the
# same names in both.
set ::env(OPENROAD_HIERARCHICAL) 1
load_design 1_2_yosys.v 1_2_yosys.sdc
set start_time [clock seconds]

# Run top instances
set tops $::env(FL_RUN_TOPS)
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
if { [llength $instances] == 0 } {
  error "port budget bits: no instance of $tops"
}

source [file join [file dirname [info script]] port_budget_runs.tcl]

proc fl_pin_name { pin } {
  if { [get_property $pin is_port] } {
    return "port:[get_full_name $pin]"
  }
  return [get_full_name $pin]
}

# Bits and nets
# An output bit keeps its driver, an input bit the loads inside its
# instance. A crossing net keeps its loads grouped by receiving run, each
# group to get a buffer of its own, and the top ports among its loads apart.
set out [open $::env(FL_BUDGET_BITS).tmp w]
foreach name [dict keys $run_names] {
  puts $out [list run $name]
}
set nets_seen {}
set bit_count 0
set net_count 0
foreach entry $instances {
  lassign $entry top instance_name instance
  set prefix "$instance_name/"
  set iterator [$instance pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    set bit [get_name [$pin port]]
    if { $bit == "clk_i" } {
      continue
    }
    set direction [get_property $pin direction]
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
      puts $out [list bit $top $bit $direction "" {}]
      incr bit_count
      continue
    }
    set driver_name [fl_pin_name $driver]
    set inside {}
    if { $direction == "input" } {
      foreach load $loads {
        if { [string first $prefix [get_full_name $load]] == 0 } {
          lappend inside [get_full_name $load]
        }
      }
    }
    puts $out [list bit $top $bit $direction $driver_name $inside]
    incr bit_count
    if { [dict exists $nets_seen $driver_name] } {
      continue
    }
    dict set nets_seen $driver_name 1
    set driver_run [expr { [get_property $driver is_port] ? "" : [fl_run [get_full_name $driver]] }]
    set groups {}
    set ports {}
    foreach load $loads {
      if { [get_property $load is_port] } {
        if { $driver_run != "" } {
          lappend ports [fl_pin_name $load]
        }
        continue
      }
      set load_run [fl_run [get_full_name $load]]
      if { $load_run != $driver_run } {
        dict lappend groups $load_run [get_full_name $load]
      }
    }
    if { [dict size $groups] > 0 || [llength $ports] > 0 } {
      puts $out [list net $driver_name $groups $ports]
      incr net_count
    }
  }
  $iterator finish
}
close $out
file rename -force $::env(FL_BUDGET_BITS).tmp $::env(FL_BUDGET_BITS)
puts [format "port budget bits: %d bits of %d run instances, %d crossing nets, %d s" $bit_count \
  [llength $instances] $net_count [expr { [clock seconds] - $start_time }]]
