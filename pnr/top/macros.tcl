# Places of the four cores, by their tile's row and column in the mesh, on the grid that
# pnr/top/config.mk sets out, and of each router's register files next to its core

proc grid_up {value} {
  return [expr {2.16 * int(($value + 2.159) / 2.16)}]
}

proc grid_down {value} {
  return [expr {2.16 * floor($value / 2.16)}]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cores
set cores {}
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
  dict set cores "$row $column" [list $x $y $width]
}

# Router register files
# The core has most of its pins on its south edge, where its NI and router are placed. Left to the
# macro placer, the register files went to far corners of the die and their router's paths crossed
# it, so each tile's register files are set in one row below its core, centred on that edge, with
# a gap between them for pin access.
set gap 8.64
set rows {}
foreach inst [$block getInsts] {
  if {![string match fakeregfile* [[$inst getMaster] getName]]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_row\\?\[([0-9]+)\\?\]\.g_column\\?\[([0-9]+)\\?\]\.u_tile\.u_router\.g_input\\?\[([0-9]+)\\?\]} \
      $name -> row column input]} {
    puts "macros.tcl: $name is not a router's register file, so the macro placer takes it"
    continue
  }
  dict lappend rows "$row $column" [list $input $inst]
}
dict for {tile files} $rows {
  if {![dict exists $cores $tile]} {
    error "macros.tcl: tile $tile has register files and no core"
  }
  lassign [dict get $cores $tile] core_x core_y core_width
  set files [lsort -integer -index 0 $files]
  set master [[lindex $files 0 1] getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set count [llength $files]
  set span [expr {$count * $width + ($count - 1) * $gap}]
  set x [grid_down [expr {$core_x + ($core_width - $span) / 2}]]
  set y [grid_down [expr {$core_y - $height - 2 * 2.16}]]
  foreach entry $files {
    place_macro -macro_name [[lindex $entry 1] getName] -location [list $x $y] -orientation R0
    set x [grid_up [expr {$x + $width + $gap}]]
  }
}
