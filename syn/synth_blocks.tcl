# Block instances in a run that places blocks

# The frontend hands a black box every parameter of its module, local ones
# included, and the netlist reader of the flow rejects a parameter on a cell.
# The block was built with its own values, so we drop them here.
foreach cell $::env(FL_BLOCK_CELLS) {
  set dump [tee -q -s result.string dump t:$cell]
  foreach {match name} [regexp -all -inline {parameter \\(\S+)} $dump] {
    setparam -unset $name t:$cell
  }
}
