# Places of the four cores, by their tile's row and column in the mesh, on the grid that
# pnr/top/config.mk sets out

proc grid_up {value} {
  return [expr {2.16 * int(($value + 2.159) / 2.16)}]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ne "chw_core"} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\\?\[([0-9]+)\\?\]\.g_column\\?\[([0-9]+)\\?\]} $name -> row column]} {
    error "macros.tcl: no tile row and column in the core instance $name"
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set pitch_x [grid_up [expr {$width + $::env(PNR_CORE_CHANNEL)}]]
  set pitch_y [grid_up [expr {$height + $::env(PNR_CORE_CHANNEL)}]]
  set x [expr {[grid_up $::env(PNR_CORE_MARGIN)] + $column * $pitch_x}]
  set y [expr {[grid_up $::env(PNR_CORE_MARGIN)] + $row * $pitch_y}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
}
