# Figures of a routed block for make pnr, run by the flow after its final report (POST_FINAL_REPORT_TCL)
# Writes figures.tsv into the block's run folder: routed and unrouted signal nets, and the worst
# setup and hold slack of each corner on the extracted layout with propagated clocks.

set figures_file $::env(PNR_FIGURES)
set figures [open $figures_file w]

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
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
puts $figures "instances\t[llength [$block getInsts]]"

# Worst slack per corner, in the libraries' unit (ps)
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup max hold min} {
    set slack [worst_slack -$limit -corner $corner]
    puts $figures "slack\t$corner\t$kind\t[format %.1f $slack]"
  }
}
close $figures
