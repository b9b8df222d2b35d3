# Register files on the pin-access grid, run after macro placement (POST_MACRO_PLACE_TCL)
# The register file has its M4 pins in one column at its edge, 24 nm from the ends of its wide M4
# supply rails. Where an M3 or M5 track runs within a few nm of that column, the router leaves
# spacing and end-of-line faults there that it cannot clear. Each register file is moved by at most
# 72 nm so that its pin column lies 120 nm past an M5 track in the 144 nm period of the M3 and M5
# tracks, 24 nm from the nearest M5 track and 15 nm from the nearest M3 track.

set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set track_x [[$block findTrackGrid $m5] getGridX]
set origin [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $origin}]
set period [expr {3 * $pitch}]
set target [expr {$period - $pitch / 2}]

foreach inst [$block getInsts] {
  if {![string match fakeregfile* [[$inst getMaster] getName]]} {
    continue
  }
  set column {}
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net ne "NULL" && [lsearch -exact {POWER GROUND} [$net getSigType]] < 0} {
      set box [$iterm getBBox]
      set column [expr {([$box xMin] + [$box xMax]) / 2}]
      break
    }
  }
  if {$column eq {}} {
    continue
  }
  set shift [expr {$target - ($column - $origin) % $period}]
  if {$shift > $period / 2} {
    set shift [expr {$shift - $period}]
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
}
