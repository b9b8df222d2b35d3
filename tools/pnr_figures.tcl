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

# Worst slack of a set of paths ("none" where none is timed) and the names of their ends
proc pnr_worst_paths {corner limit args} {
  set worst none
  set ends {}
  foreach path [find_timing_paths -path_delay $limit -corner $corner -group_path_count 1000000 \
                  -endpoint_path_count 1 {*}$args] {
    set slack [get_property $path slack]
    dict set ends [get_full_name [get_property $path endpoint]] 1
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return [list $worst [dict keys $ends]]
}

# Cells of the hard blocks inside this block, SRAM macros aside
set hard_masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && ![regexp {^fake(ram|regfile)} [$master getName]]} {
    dict set hard_masters [$master getName] 1
  }
}
set hard_cells {}
foreach master [dict keys $hard_masters] {
  set hard_cells [concat $hard_cells [get_cells -filter "ref_name == $master"]]
}

# Pins of those cells whose names fit PNR_LINK_PINS, in one direction
proc pnr_link_pins {cells direction} {
  set pins {}
  if {[llength $cells] == 0} {
    return $pins
  }
  foreach pin [get_pins -of_objects $cells -filter "direction == $direction"] {
    foreach pattern $::env(PNR_LINK_PINS) {
      if {[string match $pattern [get_property $pin lib_pin_name]]} {
        lappend pins $pin
        break
      }
    }
  }
  return $pins
}

# Hold on the wires between the hard blocks and to the logic beside them, into their link pins and
# out of them
if {[info exists ::env(PNR_LINK_PINS)] && $::env(PNR_LINK_PINS) ne ""} {
  set link_inputs [pnr_link_pins $hard_cells input]
  set link_outputs [pnr_link_pins $hard_cells output]
  puts $figures "link_pins\t[llength $link_inputs]\t[llength $link_outputs]"
  foreach corner $::env(CORNERS) {
    set worst none
    set ends {}
    foreach {option pins} [list -to $link_inputs -through $link_outputs] {
      if {[llength $pins] > 0} {
        lassign [pnr_worst_paths $corner min $option $pins] slack names
        foreach name $names {
          dict set ends $name 1
        }
        if {$slack ne "none" && ($worst eq "none" || $slack < $worst)} {
          set worst $slack
        }
      }
    }
    if {$worst ne "none"} {
      set worst [format %.1f $worst]
    }
    puts $figures "link_hold\t$corner\t$worst\t[dict size $ends]"
  }
}

# The bound on a raw reset into every reset stage, with the count of its ends and of those at the
# pins of the hard blocks
if {[info exists ::env(PNR_STAGED_RESETS)] && $::env(PNR_STAGED_RESETS) ne ""} {
  set hard_names {}
  foreach cell $hard_cells {
    dict set hard_names [get_full_name $cell] 1
  }
  foreach corner $::env(CORNERS) {
    set worst none
    set ends 0
    set hard_ends 0
    foreach path [find_timing_paths -path_delay max -corner $corner -group_path_count 1000000 \
                    -endpoint_path_count 1 -from [get_ports $::env(PNR_STAGED_RESETS)]] {
      set slack [get_property $path slack]
      incr ends
      set cell [get_cells -quiet -of_objects [get_property $path endpoint]]
      if {[llength $cell] == 1 && [dict exists $hard_names [get_full_name $cell]]} {
        incr hard_ends
      }
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst ne "none"} {
      set worst [format %.1f $worst]
    }
    puts $figures "reset_bound\t$corner\t$worst\t$ends\t$hard_ends"
  }
}
close $figures
