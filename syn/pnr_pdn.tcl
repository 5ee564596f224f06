# Power grid of a run that places blocks

# The core grid is the platform's M1, M2, M5 and M6 grid. A RAM macro has its
# rails on M4 and meets the M5 straps above it. A block takes every layer up
# to M5, so the M6 straps that cross it are tied to its M5 grid. We name
# the masters of each macro grid, so that no macro falls under two grids.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Macro grids
set ram_masters {}
foreach inst [find_macros] {
  set master [[$inst getMaster] getName]
  if { $master ni $::env(FL_BLOCK_CELLS) && $master ni $ram_masters } {
    lappend ram_masters $master
  }
}

if { [llength $ram_masters] > 0 } {
  define_pdn_grid -name {ram_grid} -voltage_domains {CORE} -macro \
    -cells $ram_masters -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}

define_pdn_grid -name {block_grid} -voltage_domains {CORE} -macro \
  -cells $::env(FL_BLOCK_CELLS) -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {block_grid} -layers {M5 M6}
