# =============================================================================
# pnr_sta.tcl : routed timing per corner, cells and unrouted nets
# =============================================================================
# Environment: PNR_WC_LIBS, PNR_BC_LIBS, PNR_RESULTS

define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(PNR_RESULTS)/6_final.odb
read_sdc $::env(PNR_RESULTS)/6_final.sdc
read_spef $::env(PNR_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

# ============================================================================
# Timing per corner
# ============================================================================
source [file join [file dirname [info script]] pnr_timing.tcl]

# ============================================================================
# Cells and routing
# ============================================================================
# Fill, tap and decap cells are physical only and are not counted
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[regexp {^(FILLER|TAPCELL|DECAP)} $name]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts "== Design"
puts "cells $cells"
puts "macros $macros"
puts "unrouted_nets $unrouted"
report_design_area
puts "== End"
