# Power grid of a run that places blocks

# The core grid and the RAM macro grids are the platform's own. Its M5 straps
# stop at a block, whose layers up to M5 are taken, and the M6 straps that
# cross the block are tied down to its M5 grid.
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

define_pdn_grid -name block_grid -voltage_domains {CORE} -macro \
  -cells $::env(FL_BLOCK_CELLS) -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid block_grid -layers {M5 M6}
