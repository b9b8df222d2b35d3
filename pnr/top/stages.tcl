# Each tile's first reset stage beside its tile (POST_GLOBAL_PLACE_TCL)
# Global placement leaves these flops near the synchronizer that feeds all of them, so the wire from
# a flop to its tile can be as long as the array. The synchronizer's output has a whole cycle to
# reach a flop, but the flop's release must pass the tile's input logic in the same cycle as the
# wire, so each flop is moved beside its tile's pin, and detailed placement then gives it a legal
# site there. The buffers that placement added on its output move with it.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set tiles 0
foreach tile [$block getInsts] {
  if {[[$tile getMaster] getName] ne "chw_tile"} {
    continue
  }
  incr tiles
  set pin [$tile findITerm rst_mesh_stage_n]
  if {$pin eq "NULL" || [$pin getNet] eq "NULL"} {
    error "stages.tcl: [$tile getName] has no connected rst_mesh_stage_n"
  }
  set driver ""
  foreach iterm [[$pin getNet] getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver [[$iterm getInst] getName]
    }
  }
  if {![regexp {^(.*\.u_stage/)[^/]+$} $driver -> prefix]} {
    error "stages.tcl: the reset stage of [$tile getName] is driven by '$driver', not by a stage"
  }

  # The pin is on the tile's south edge, and the stage goes just below it, in the channel
  set box [$pin getBBox]
  set x [expr {([$box xMin] + [$box xMax]) / 2}]
  set y [expr {[$box yMin] - round(2.0 * $dbu)}]
  set cells 0
  foreach inst [$block getInsts] {
    if {[string equal -length [string length $prefix] $prefix [$inst getName]]} {
      $inst setLocation $x $y
      incr cells
    }
  }
  puts "stages.tcl: [$tile getName]: $cells cells of ${prefix}* moved beside its pin"
}
if {$tiles == 0} {
  error "stages.tcl: no tile in the array"
}
