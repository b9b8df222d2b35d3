# Figures of a routed block for make pnr, run by the flow after its final report (POST_FINAL_REPORT_TCL)
# Writes figures.tsv into the block's run folder: cells, macros and their area, placement faults,
# routed and unrouted signal nets, and the worst setup and hold slack of each corner on the extracted
# layout with propagated clocks.

set figures_file $::env(PNR_FIGURES)
set figures [open $figures_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and macros
# Fill, tap and end cells are left out of the cells, as the routed netlist leaves them out.
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set unplaced 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {![$inst isPlaced]} {
    incr unplaced
  }
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} [$master getType]] < 0} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
puts $figures "cells\t$cells"
puts $figures "cell_area\t[format %.1f $cell_area]"
puts $figures "macros\t$macros"
puts $figures "macro_area\t[format %.1f $macro_area]"
puts $figures "die_area\t[format %.1f [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]]"
puts $figures "unplaced_instances\t$unplaced"

# Overlaps and sites, which check_placement reports as an error
if {[catch {check_placement -verbose} message]} {
  puts $figures "placement_faults\t1"
  puts "pnr_figures: $message"
} else {
  puts $figures "placement_faults\t0"
}

# Signal nets with two or more pins and no wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $figures "signal_nets\t$signal_nets"
puts $figures "unrouted_nets\t$unrouted_nets"
puts $figures "design_is_routed\t[design_is_routed]"

# Worst slack per corner, in the libraries' unit (ps)
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup max hold min} {
    set slack [worst_slack -$limit -corner $corner]
    puts $figures "slack\t$corner\t$kind\t[format %.1f $slack]"
  }
}
close $figures
