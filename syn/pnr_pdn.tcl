# =============================================================================
# pnr_pdn.tcl : power grid of a laid-out unit
# =============================================================================

# A block brings its own grid up to M6, where its power pins are, and its
# abstract blocks M1 to M6. The unit's grid is the platform's one with M7
# stripes added, which run over the blocks and connect to their M6 pins.

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

# Voltage domain
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Blocks and RAM macros
set pnr_pdn_blocks {}
set pnr_pdn_rams {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $::env(PNR_HARD_BLOCKS) [$master getName]] >= 0 } {
    dict set pnr_pdn_blocks [$master getName] 1
  } elseif { [$master isBlock] } {
    dict set pnr_pdn_rams [$master getName] 1
  }
}
if { [dict size $pnr_pdn_blocks] > 0 } {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro \
    -cells [dict keys $pnr_pdn_blocks] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}

# A RAM macro has its power pins on M4 and blocks M1 to M4, so the M5 stripes
# that run over it connect to its pins
if { [dict size $pnr_pdn_rams] > 0 } {
  define_pdn_grid -name {rams} -voltage_domains {CORE} -macro \
    -cells [dict keys $pnr_pdn_rams] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}
