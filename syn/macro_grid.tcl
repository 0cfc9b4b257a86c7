# Rows of macros from the bottom of the core, in name order so that the tiles of one array sit
# together. The hierarchical macro placer ran for over half an hour on the 480 macros of the
# default build without a result, so that build uses this fixed grid and leaves the upper part
# of the core to the cells, and so does prg_ledger's unit layout (see syn/config.mk). A procedure
# keeps its names out of the flow's global variables.
#
# Names sort as a dictionary, so that tile row 2 comes before tile row 10 and the rows of one
# read-select group are neighbours. Every macro row has a channel of standard-cell rows below it,
# beside the read-data pins at the bottom of each tile. Without it the halos closed the whole
# array to cells, and detailed placement found no site for the resizer's wire buffers there.
proc place_macro_grid {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr { round($halo_x * $dbu) }]
  set halo_y [expr { round($halo_y * $dbu) }]
  set site_width [expr { round(0.054 * $dbu) }]
  set row_height [expr { round(0.270 * $dbu) }]
  set channel [expr { 40 * $row_height }]

  # MACROS IN ORDER
  set macros {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      lappend macros [list [$master getName] [$inst getName] [$master getWidth] [$master getHeight]]
    }
  }
  set macros [lsort -index 0 [lsort -dictionary -index 1 $macros]]

  # ROWS
  set x [expr { [$core xMin] + $halo_x }]
  set y [expr { [$core yMin] + $channel + $halo_y }]
  set row_top $y
  set row_master ""
  foreach macro $macros {
    lassign $macro master name width height
    if { $row_master != "" && ($master != $row_master || $x + $width + $halo_x > [$core xMax]) } {
      set x [expr { [$core xMin] + $halo_x }]
      set y [expr { $row_top + 2 * $halo_y + $channel }]
    }
    set row_master $master
    set x [expr { int(ceil(double($x) / $site_width)) * $site_width }]
    set y [expr { int(ceil(double($y) / $row_height)) * $row_height }]
    if { $y + $height + $halo_y > [$core yMax] } {
      error "macro grid: $name does not fit in the core"
    }
    place_macro -macro_name $name -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] \
      -orientation R0
    set row_top [expr { max($row_top, $y + $height) }]
    set x [expr { $x + $width + 2 * $halo_x }]
  }
  puts "macro grid: [llength $macros] macros below y = [expr { double($row_top) / $dbu }] um"
}

place_macro_grid
