# Timing constraints for Flufftail-AMO and its units on ASAP7 (times in ps)

set clk_period 2500
set clk_port_name clk_i
set reset_port_name rst_ni

# Port budgets
# At the top the fabric and home partners launch from and capture into flops
# of their own, so each side of a port gets a fifth of the cycle. A path that
# runs straight from an input to an output (home D to E) is then left
# 1,500 ps. A unit run takes the maximum delay of each port from the budget
# table that make synth writes for the run's sizes (syn/port_budgets_full.txt
# or syn/port_budgets_reduced.txt), and a port missing
# from the table gets 500 ps.
set input_delay_max 500
set output_delay_max 500

# An input cannot change earlier than one fast-corner clock-to-output of the
# partner flop (about 32 ps for DFFHQNx1). Outputs must stay stable for 20 ps
# after the edge, which covers the partner's hold time (under 10 ps at the
# fast corner) and some skew between the two clock trees.
set input_delay_min 30
set output_delay_min -20

# Clock
# A purely combinational part of a unit has no clock port, so it is timed
# between the flops of its neighbours through a virtual clock.
set clk_ports [get_ports -quiet $clk_port_name]
if { [llength $clk_ports] > 0 } {
  create_clock -name clk_i -period $clk_period $clk_ports
} else {
  create_clock -name clk_i -period $clk_period
}
set clk [get_clocks clk_i]

# Ports
# Every port but the clock gets both delays, the reset included.
set reset_ports [get_ports -quiet $reset_port_name]
set data_inputs [all_inputs -no_clocks]

# The partner flops hang on the same clock tree as ours, so the port delays
# count from the clock as it reaches one of our own flops (the first by
# name), not from the ideal edge. Counted from the ideal edge, a 30 ps input
# met a macro clock 300 ps down the built tree at the slow corner, and the
# hold repair of egress ran out of buffers. Before the tree is built both
# edges are the same. A unit without flops is timed from the virtual clock.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [list [get_full_name $pin] $pin]
}
set reference {}
if { [llength $clock_pins] > 0 } {
  set reference [list -reference_pin [lindex [lsort -index 0 $clock_pins] 0 1]]
}

set top_name fl_amo
if { [info exists ::env(DESIGN_NAME)] } {
  set top_name $::env(DESIGN_NAME)
}

# A row names one bit (acc_lb_wb_i[7]), a range of bits (acc_lb_wb_i[588:0]) or
# a scalar port, and only the rows of the run's own sizes are taken.
proc fl_read_budgets { top sizes } {
  set budgets {}
  if { ![info exists ::env(FL_PORT_BUDGETS)] || ![file readable $::env(FL_PORT_BUDGETS)] } {
    return $budgets
  }
  set table [open $::env(FL_PORT_BUDGETS) r]
  while { [gets $table line] >= 0 } {
    if { [string index $line 0] == "#" || [string trim $line] == "" } {
      continue
    }
    if { [llength $line] != 6 } {
      error "constraint.sdc: unparsed line in $::env(FL_PORT_BUDGETS): $line"
    }
    lassign $line row_sizes design port direction delay
    if { $row_sizes != $sizes || $design != $top } {
      continue
    }
    if { [regexp {^(.*)\[([0-9]+):([0-9]+)\]$} $port -> name high low] } {
      for { set bit $low } { $bit <= $high } { incr bit } {
        dict set budgets "$name\[$bit\]" $delay
      }
    } else {
      dict set budgets $port $delay
    }
  }
  close $table
  return $budgets
}

proc fl_group_ports { ports budgets default missing_name } {
  upvar $missing_name missing
  set groups {}
  foreach port $ports {
    set name [get_full_name $port]
    if { [dict exists $budgets $name] } {
      dict lappend groups [dict get $budgets $name] $port
    } else {
      dict lappend groups $default $port
      set bus [regsub {\[[0-9]+\]$} $name {}]
      if { [lsearch -exact $missing $bus] < 0 } {
        lappend missing $bus
      }
    }
  }
  return $groups
}

set sizes full
if { [info exists ::env(FL_SIZES)] && $::env(FL_SIZES) != "" } {
  set sizes $::env(FL_SIZES)
}
set budgets {}
if { $top_name != "fl_amo" } {
  set budgets [fl_read_budgets $top_name $sizes]
}
set missing {}
set input_groups [fl_group_ports $data_inputs $budgets $input_delay_max missing]
set output_groups [fl_group_ports [all_outputs] $budgets $output_delay_max missing]
if { $top_name != "fl_amo" && [llength $missing] > 0 } {
  puts "constraint.sdc: no budget for [join $missing {, }] of $top_name at $sizes sizes, so 500 ps"
}

dict for {delay ports} $input_groups {
  set_input_delay -max $delay -clock $clk {*}$reference $ports
}
dict for {delay ports} $output_groups {
  set_output_delay -max $delay -clock $clk {*}$reference $ports
}
set_input_delay -min $input_delay_min -clock $clk {*}$reference $data_inputs
set_output_delay -min $output_delay_min -clock $clk {*}$reference [all_outputs]

# Drive and load of unit ports
# A unit input is driven by a BUFx2 of the neighbour or of the top level. An
# output drives 4 fF, about 20 um of signal wire and one buffer input, because
# longer wires at the top level get buffers of their own, which the
# allowance in the budgets pays for.
if { $top_name != "fl_amo" } {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 4 [all_outputs]
}

# Reset
# At the top rst_ni may change at any time and its release goes through the
# two-flop synchronizer, so it is not timed there. A unit gets its rst_ni from
# that synchronizer's flop, so in a unit run the recovery and removal checks
# from the port stay on.
if { [llength $reset_ports] > 0 && $top_name == "fl_amo" } {
  set_false_path -from $reset_ports
}

# Until the design is placed the synchronized reset is one unbuffered net to
# every flop, and its recovery and removal slacks only show that load. We turn
# those checks off before placement and time data pins alone.
proc fl_design_is_placed { } {
  if { [llength [info commands ord::get_db_block]] == 0 } {
    return 1
  }
  set block [ord::get_db_block]
  if { $block == "NULL" } {
    return 1
  }
  set insts [$block getInsts]
  if { [llength $insts] == 0 } {
    return 1
  }
  return [[lindex $insts 0] isPlaced]
}

if { ![fl_design_is_placed] } {
  set ::sta_recovery_removal_checks_enabled 0
}
