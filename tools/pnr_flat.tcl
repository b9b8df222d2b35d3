# Link hold and the reset bound of a routed block with its hard blocks flat, for make pnr
# Run by the flow's run target in the block's folder, after the layout. Writes PNR_FLAT_FIGURES only
# once every figure is found, so a failed run leaves no file.

# Libraries of each corner
# The hard blocks are read from their routed netlists, so their own abstracts are left out, and the
# blocks hardened inside them (PNR_FLAT_LIBS_<corner>) and their SRAM macros come in instead.
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  set libs [concat $::env(${corner}_NLDM_LIB_FILES) $::env(ADDITIONAL_LIBS) $::env(PNR_FLAT_LIBS_$corner)]
  foreach macro $::env(PNR_FLAT_MACROS) {
    lappend libs $::env(LIB_DIR)/$macro.lib
  }
  foreach lib [lsort -unique $libs] {
    read_liberty -corner $corner $lib
  }
}

# Netlists, constraints and parasitics
foreach folder $::env(PNR_FLAT_RESULTS) {
  read_verilog $folder/6_final.v
}
read_verilog $::env(RESULTS_DIR)/6_final.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set hard_cells {}
foreach folder $::env(PNR_FLAT_RESULTS) top $::env(PNR_FLAT_TOPS) {
  foreach cell [get_cells -hierarchical -filter "ref_name == $top"] {
    read_spef -path [get_full_name $cell] $folder/6_final.spef
    lappend hard_cells $cell
  }
}
if {[llength $hard_cells] == 0} {
  error "pnr_flat: no instance of $::env(PNR_FLAT_TOPS)"
}
set lines [list "hard_cells\t[llength $hard_cells]"]

# A hard block laid out again after this block is not the one that this block placed.
set newer {}
foreach folder $::env(PNR_FLAT_RESULTS) {
  if {[file mtime $folder/6_final.v] > [file mtime $::env(RESULTS_DIR)/6_final.v]} {
    lappend newer [file tail [file dirname $folder]]
  }
}
lappend lines "hard_newer\t[join $newer { }]"

# Slack of each end of the paths that the options select
proc pnr_flat_ends {corner limit args} {
  set ends {}
  foreach path [find_timing_paths -path_delay $limit -corner $corner -group_path_count 1000000 \
                  -endpoint_path_count 1 {*}$args] {
    set name [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    if {![dict exists $ends $name] || $slack < [dict get $ends $name]} {
      dict set ends $name $slack
    }
  }
  return $ends
}

# Worst of those slacks, "none" where no path is timed
proc pnr_flat_worst {ends} {
  if {[dict size $ends] == 0} {
    return none
  }
  return [format %.1f [tcl::mathfunc::min {*}[dict values $ends]]]
}

# Hold through the hard blocks' pins toward their neighbours, both ways
if {$::env(PNR_LINK_PINS) ne ""} {
  set pins {}
  foreach cell $hard_cells {
    foreach pattern $::env(PNR_LINK_PINS) {
      set pins [concat $pins [get_pins -quiet [get_full_name $cell]/$pattern]]
    }
  }
  lappend lines "flat_link_pins\t[llength $pins]"
  foreach corner $::env(CORNERS) {
    set ends [pnr_flat_ends $corner min -through $pins]
    lappend lines "flat_link_hold\t$corner\t[pnr_flat_worst $ends]\t[dict size $ends]"
    report_checks -path_delay min -corner $corner -through $pins
  }
}

# The raw resets into every reset stage, with the ends inside the hard blocks, how many blocks they
# reach and their worst slack
if {$::env(PNR_STAGED_RESETS) ne ""} {
  set resets [get_ports $::env(PNR_STAGED_RESETS)]
  foreach corner $::env(CORNERS) {
    set ends [pnr_flat_ends $corner max -from $resets]
    set hard_ends {}
    set reached 0
    foreach cell $hard_cells {
      set prefix [get_full_name $cell]/
      set inside [dict filter $ends script {name slack} {
        string equal -length [string length $prefix] $prefix $name
      }]
      set hard_ends [dict merge $hard_ends $inside]
      if {[dict size $inside] > 0} {
        incr reached
      }
    }
    lappend lines [join [list flat_reset_bound $corner [pnr_flat_worst $ends] [dict size $ends] \
                           [dict size $hard_ends] $reached [pnr_flat_worst $hard_ends]] \t]
    report_checks -path_delay max -corner $corner -from $resets -group_path_count 1000 \
      -endpoint_path_count 1 -format end
    report_checks -path_delay max -corner $corner -from $resets
  }
}

set figures [open $::env(PNR_FLAT_FIGURES) w]
puts $figures [join $lines \n]
close $figures
