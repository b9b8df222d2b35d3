# Pins of the tile, each link on the edge that faces its neighbour
# A link's pins share one stretch of its edge by the router's corner: the north and south links
# along the column, the east and west links along the strip. The same stretch of the opposite edge
# holds the neighbour's end of the link, so every link crosses only the channel between two tiles.
# The barrier tree's pins and the rest go to the south edge, east of the register files, and the
# tree runs along each row and down column 0 to the root.

set block [ord::get_db_block]
set column_end [expr {2.16 + $::env(PNR_TILE_COLUMN)}]
set strip_end [expr {2.16 + $::env(PNR_TILE_STRIP)}]
set regions [list top:2.16-$column_end right:2.16-$strip_end bottom:2.16-$column_end left:2.16-$strip_end]

# Link ports carry one slice of their bits for each of the four links, in the order N, E, S, W.
set widths {}
foreach bterm [$block getBTerms] {
  if {[regexp {^(link_[a-z_]+)\[[0-9]+\]$} [$bterm getName] -> port]} {
    dict incr widths $port
  }
}
set links {{} {} {} {}}
set others {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^(link_[a-z_]+)\[([0-9]+)\]$} $name -> port bit]} {
    set link [expr {$bit / ([dict get $widths $port] / 4)}]
    lset links $link [concat [lindex $links $link] [list $name]]
  } elseif {[lsearch -exact {POWER GROUND} [$bterm getSigType]] < 0} {
    lappend others $name
  }
}

foreach link {0 1 2 3} {
  if {[llength [lindex $links $link]] == 0} {
    error "pins.tcl: no pins for link $link"
  }
  set_io_pin_constraint -pin_names [lindex $links $link] -region [lindex $regions $link]
}
set_io_pin_constraint -pin_names $others -region bottom:[expr {$column_end + 90}]-[expr {$column_end + 350}]
