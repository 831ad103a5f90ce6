# =============================================================================
# pnr_blocks.tcl : grid placement of a unit's hard blocks
# =============================================================================

# The flow's macro placer stops with MPL-0045 on a unit whose only macros are
# four bank blocks, so every block instance is placed here on a grid centred
# in the core, with equal channels between the blocks and the core edge for
# the unit's own cells. The placer then finds no macro left to place.
set pnr_block_masters $::env(PNR_HARD_BLOCKS)
set pnr_block_db [ord::get_db_block]
set pnr_block_insts {}
foreach inst [$pnr_block_db getInsts] {
  if { [lsearch -exact $pnr_block_masters [[$inst getMaster] getName]] >= 0 } {
    lappend pnr_block_insts $inst
  }
}
set pnr_block_insts [lsort -command {apply {{a b} {
  string compare [$a getName] [$b getName]
}}} $pnr_block_insts]

if { [llength $pnr_block_insts] > 0 } {
  # Grid size
  set count [llength $pnr_block_insts]
  set columns [expr { int(ceil(sqrt($count))) }]
  set rows [expr { int(ceil(double($count) / $columns)) }]
  set width 0
  set height 0
  foreach inst $pnr_block_insts {
    set width [expr { max($width, [[$inst getMaster] getWidth]) }]
    set height [expr { max($height, [[$inst getMaster] getHeight]) }]
  }

  # Channels
  set core [$pnr_block_db getCoreArea]
  set gap_x [expr { ([$core dx] - $columns * $width) / ($columns + 1) }]
  set gap_y [expr { ([$core dy] - $rows * $height) / ($rows + 1) }]
  if { $gap_x <= 0 || $gap_y <= 0 } {
    error "pnr_blocks: $count blocks do not fit in the core"
  }

  # Placement, row by row from the lower left
  set dbu [$pnr_block_db getDbUnitsPerMicron]
  set index 0
  foreach inst $pnr_block_insts {
    set column [expr { $index % $columns }]
    set row [expr { $index / $columns }]
    set x [expr { ([$core xMin] + $gap_x + $column * ($width + $gap_x)) / double($dbu) }]
    set y [expr { ([$core yMin] + $gap_y + $row * ($height + $gap_y)) / double($dbu) }]
    log_cmd place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
    incr index
  }
}
