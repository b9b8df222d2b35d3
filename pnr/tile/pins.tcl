# Pins of the tile, each link on the edge that faces its neighbour
# A link's pins share one stretch of its edge by the router's corner: the north and south links
# along the column, the east and west links along the strip. The same stretch of the opposite edge
# holds the neighbour's end of the link, so every link crosses only the channel between two tiles.
# The barrier tree runs along each row and down column 0 to the root. Its wires from a parent to
# its children take the south-west corner itself, ahead of the links: the children's bus on the
# south edge and the parent's on the west edge, so that a wire to the east child runs straight
# along the channel below the row and one to the north child straight up the channel west of the
# column, each about one tile long. The rest of the tree's pins and the other pins go to the south
# edge, east of the register files, but for the reset stage's pin (below).

set block [ord::get_db_block]
set corner_end [expr {2.16 + $::env(PNR_TILE_CORNER)}]
set link_start [expr {$corner_end + 2.16}]
set column_end [expr {2.16 + $::env(PNR_TILE_COLUMN)}]
set strip_end [expr {2.16 + $::env(PNR_TILE_STRIP)}]
set regions [list top:$link_start-$column_end right:$link_start-$strip_end \
                 bottom:$link_start-$column_end left:$link_start-$strip_end]

# Link ports carry one slice of their bits for each of the four links, in the order N, E, S, W.
set widths {}
foreach bterm [$block getBTerms] {
  if {[regexp {^(link_[a-z_]+)\[[0-9]+\]$} [$bterm getName] -> port]} {
    dict incr widths $port
  }
}
set links {{} {} {} {}}
set children {}
set parent {}
set stage {}
set others {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[regexp {^(link_[a-z_]+)\[([0-9]+)\]$} $name -> port bit]} {
    set link [expr {$bit / ([dict get $widths $port] / 4)}]
    lset links $link [concat [lindex $links $link] [list $name]]
  } elseif {[string match node_child_* $name]} {
    lappend children $name
  } elseif {[string match parent_node_* $name]} {
    lappend parent $name
  } elseif {$name eq "rst_mesh_stage_n"} {
    set stage $name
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
foreach {bus pins} [list children $children parent $parent] {
  if {[llength $pins] == 0} {
    error "pins.tcl: no pins for the tree's $bus bus"
  }
}
set_io_pin_constraint -pin_names $children -region bottom:2.16-$corner_end
set_io_pin_constraint -pin_names $parent -region left:2.16-$corner_end

# The release from the tile's first reset stage comes from a flop that the array places beside this
# pin (pnr/top/stages.tcl), fed from the array's synchronizer in the margin west of column 0, so the
# pin sits near the west end of the south edge, just past the south link.
if {$stage eq ""} {
  error "pins.tcl: no pin for the tile's reset stage"
}
set_io_pin_constraint -pin_names $stage -region bottom:[expr {$column_end + 2.16}]-[expr {$column_end + 4.32}]
set_io_pin_constraint -pin_names $others -region bottom:[expr {$column_end + 90}]-[expr {$column_end + 350}]
