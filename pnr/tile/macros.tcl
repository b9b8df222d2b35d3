# Places of the core and of the router's register files in the tile, on the grid that
# pnr/tile/config.mk sets out

proc grid_up {value} {
  return [expr {2.16 * int(($value + 2.159) / 2.16)}]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set left [grid_up [expr {2.16 + $::env(PNR_TILE_COLUMN)}]]
set bottom [grid_up [expr {2.16 + $::env(PNR_TILE_STRIP)}]]

# Core
set cores 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "chw_core"} {
    place_macro -macro_name [$inst getName] -location [list $left $bottom] -orientation R0
    incr cores
  }
}
if {$cores != 1} {
  error "macros.tcl: the tile holds $cores cores"
}

# Router register files
# One row at the foot of the strip, in the order of the router's inputs, with a gap between them
# for pin access. The router's own logic gathers around them in the corner. The row starts 21.6 um
# east of the column, because the logic in the column reaches the strip only through the corner
# between the first file and the core, which a file at the column's edge leaves too narrow.
set gap 8.64
set files {}
foreach inst [$block getInsts] {
  if {![string match fakeregfile* [[$inst getMaster] getName]]} {
    continue
  }
  if {![regexp {u_router\.g_input\\?\[([0-9]+)\\?\]} [$inst getName] -> input]} {
    error "macros.tcl: [$inst getName] is not a router's register file"
  }
  lappend files [list $input $inst]
}
set x [grid_up [expr {$left + 21.6}]]
foreach entry [lsort -integer -index 0 $files] {
  set inst [lindex $entry 1]
  place_macro -macro_name [$inst getName] -location [list $x 2.16] -orientation R0
  set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
  set x [grid_up [expr {$x + $width + $gap}]]
}
