# =============================================================================
# pnr_grt.tcl : legalizer reach for the global-route repairs
# =============================================================================

# The repairs after global routing put a buffer beside the macro pin it drives.
# When a macro row abuts the core edge, that spot lies outside every row, and
# the nearest free row is past the macro (28 um for a fakeregfile_64x64). The
# legalizer's default reach of 100 rows and 500 sites (27 um) then fails the
# step with DPL-0036, so its calls in this step are given 100 um.
set ::pnr_grt_reach {100 100}

rename ::detailed_placement ::pnr_grt_detailed_placement
proc ::detailed_placement {args} {
  if {[lsearch -exact $args -max_displacement] < 0} {
    set args [linsert $args 0 -max_displacement $::pnr_grt_reach]
  }
  ::pnr_grt_detailed_placement {*}$args
}
