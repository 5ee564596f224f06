# Power grid of a run laid out as a block

# The platform's block grid has no macro grid, so a RAM macro inside a block
# would keep its M4 rails unconnected. We add one that drops vias from the
# block's M5 straps onto them.
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

set ram_masters {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if { $master ni $ram_masters } {
    lappend ram_masters $master
  }
}

if { [llength $ram_masters] > 0 } {
  define_pdn_grid -name {ram_grid} -voltage_domains {CORE} -macro \
    -cells $ram_masters -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
