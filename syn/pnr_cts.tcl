# Clock tree with the RAM macros among the flops

# CTS gives the blocks a clock tree of their own and matches its mean latency
# to the flop tree, which offsets the clock latency inside the blocks. The
# RAM macros have none, so we show them to CTS as standard cells while it
# runs. Their write clock pin is left off meanwhile and joined to the read
# clock's net afterwards, because their Liberty model does not mark it as a
# register clock and CTS would put it back in the block tree.
rename clock_tree_synthesis fl_clock_tree_synthesis

proc clock_tree_synthesis { args } {
  set block [ord::get_db_block]

  # RAM masters and write clocks
  set masters {}
  set write_clocks {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isBlock] || ![string match fake* [$master getName]] } {
      continue
    }
    if { [lsearch -exact $masters $master] < 0 } {
      lappend masters $master
    }
    set write_clock [$inst findITerm wclk]
    set read_clock [$inst findITerm rclk]
    if { $write_clock != "NULL" && $read_clock != "NULL" } {
      if { [$write_clock getNet] == [$read_clock getNet] } {
        lappend write_clocks [list $write_clock $read_clock]
        $write_clock disconnect
      }
    }
  }

  set types {}
  foreach master $masters {
    lappend types [$master getType]
    $master setType CORE
  }
  puts "Clock tree: [llength $masters] RAM masters among the flops,\
    [llength $write_clocks] write clocks joined afterwards"

  set status [catch { fl_clock_tree_synthesis {*}$args } result options]

  # Restore
  foreach master $masters type $types {
    $master setType $type
  }
  foreach pair $write_clocks {
    lassign $pair write_clock read_clock
    $write_clock connect [$read_clock getNet]
  }
  return -options $options $result
}
