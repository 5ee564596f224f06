# One layout run top against its port budgets, before placement

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}

# Module of the run top
# Synthesis names a kept module after its instance path. Of several
# instances (FP lanes and slices) we take the first by name.
set top $::env(FL_CHECK_TOP)
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set modules {}
foreach {line name} [regexp -all -inline -line "^module \\\\($top\\\$fl_amo\[^ (\]*)" \
  [exec grep "^module .$top\\\$fl_amo" $netlist]] {
  lappend modules $name
}
if { [llength $modules] == 0 } {
  error "budget check: no module of $top in $netlist"
}
set module [lindex [lsort $modules] 0]

# Derate of the table
set table [open $::env(FL_PORT_BUDGETS) r]
set header [read $table 2000]
close $table
if { ![regexp {derated by ([0-9.]+)} $header -> derate] } {
  error "budget check: no derate in the header of $::env(FL_PORT_BUDGETS)"
}

# Timing
# The SDC picks the rows of the run top by DESIGN_NAME and FL_SIZES, the
# sizes of this netlist, and the derate is the one the budgets were made
# with.
# The reader keeps the brackets of an escaped name escaped.
read_verilog $netlist
link_design [string map {[ \\[ ] \\]} $module]
set ::env(DESIGN_NAME) $top
read_sdc $::env(SDC_FILE)
set_timing_derate -late -data -cell_delay $derate

# Before placement rst_ni is one unbuffered net to every flop, which makes
# its few data paths tens of nanoseconds long. Its budget is the default,
# so we leave it out as synth_timing.tcl does.
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

# Worst path and the port pairs that fail
proc fl_bus { pin } {
  set name [get_full_name $pin]
  if { [get_property $pin is_port] } {
    return [regsub {\[[0-9]+\]$} $name {}]
  }
  return "flop"
}

# Path objects die with the next search, so each search is read at once.
set worst [find_timing_paths -path_delay max -scenes WC -group_path_count 1]
if { [llength $worst] == 0 } {
  error "budget check: no timed path in $top"
}
set path [lindex $worst 0]
set worst_slack [get_property $path slack]
set worst_start [get_full_name [get_property $path startpoint]]
set worst_end [get_full_name [get_property $path endpoint]]

set paths [find_timing_paths -path_delay max -sort_by_slack -scenes WC \
  -group_path_count 20000 -endpoint_path_count 1 -slack_max 0]
set failing [llength $paths]
set pairs {}
foreach path $paths {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  set pair [list [fl_bus $start] [fl_bus $end]]
  if { ![dict exists $pairs $pair] } {
    dict set pairs $pair [dict create slack [get_property $path slack] count 0 \
      start [get_full_name $start] end [get_full_name $end] bits {}]
  }
  dict set pairs $pair count [expr { [dict get $pairs $pair count] + 1 }]
  if { [regexp {\[([0-9]+)\]$} [get_full_name $start] -> bit] } {
    dict set pairs $pair bits $bit 1
  }
}

# Start bits as ranges, highest first
proc fl_ranges { bits } {
  set ranges {}
  set high ""
  foreach bit [lsort -integer -decreasing $bits] {
    if { $high == "" } {
      set high $bit
    } elseif { $bit != $low - 1 } {
      lappend ranges [expr { $high == $low ? $low : "$high:$low" }]
      set high $bit
    }
    set low $bit
  }
  if { $high != "" } {
    lappend ranges [expr { $high == $low ? $low : "$high:$low" }]
  }
  return [join $ranges ,]
}

set result [format "budget check: %-24s %-7s %9.1f ps  %s -> %s  (%d endpoints below zero)" $top \
  $::env(FL_SIZES) $worst_slack $worst_start $worst_end $failing]
puts $result
set out [open $::env(FL_CHECK_OUT) w]
puts $out $result
dict for {pair figures} $pairs {
  lassign $pair from to
  puts $out [format "  %9.1f ps %5d endpoints  %s\[%s\] -> %s  (worst %s -> %s)" [dict get $figures slack] \
    [dict get $figures count] $from [fl_ranges [dict keys [dict get $figures bits]]] $to \
    [dict get $figures start] [dict get $figures end]]
}
close $out
