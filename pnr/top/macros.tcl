# Places of the four tiles, by their row and column in the mesh, on the grid that
# pnr/top/config.mk sets out

proc grid_up {value} {
  return [expr {2.16 * int(($value + 2.159) / 2.16)}]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set tiles 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "chw_tile"} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\\?\[([0-9]+)\\?\]\.g_column\\?\[([0-9]+)\\?\]} $name -> row column]} {
    error "macros.tcl: no row and column in the tile instance $name"
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set x [expr {[grid_up $::env(PNR_WEST_MARGIN)] + $column * [grid_up [expr {$width + $::env(PNR_TILE_CHANNEL)}]]}]
  set y [expr {[grid_up $::env(PNR_SOUTH_MARGIN)] + $row * [grid_up [expr {$height + $::env(PNR_TILE_CHANNEL)}]]}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr tiles
}
if {$tiles == 0} {
  error "macros.tcl: the array holds no tile"
}

# Any SRAM macro of the array's own logic is left to the macro placer.
