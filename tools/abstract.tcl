# Timing abstract of one synthesized unit, run by tools/synth.sh as: sta -no_init -exit tools/abstract.tcl
# with the settings in the environment (ABSTRACT_LIBS, ABSTRACT_NETLIST, ABSTRACT_TOP, ABSTRACT_SDC,
# ABSTRACT_OUT, ABSTRACT_REPORT)

foreach name {ABSTRACT_LIBS ABSTRACT_NETLIST ABSTRACT_TOP ABSTRACT_SDC ABSTRACT_OUT ABSTRACT_REPORT} {
  if {![info exists env($name)] || $env($name) eq ""} {
    puts stderr "abstract.tcl: $name is not set"
    exit 1
  }
}

foreach lib $env(ABSTRACT_LIBS) {
  read_liberty $lib
}
read_verilog $env(ABSTRACT_NETLIST)
link_design $env(ABSTRACT_TOP)
read_sdc $env(ABSTRACT_SDC)

# Ideal clocks and wire loads left out, as in the unit's own timing
write_timing_model -library_name $env(ABSTRACT_TOP)_abstract -cell_name $env(ABSTRACT_TOP) $env(ABSTRACT_OUT)

# Worst setup slack by clock, to compare with the unit's own figure
set report [open $env(ABSTRACT_REPORT) w]
foreach clock [all_clocks] {
  set name [get_name $clock]
  set path [find_timing_paths -path_group $name -group_path_count 1 -sort_by_slack]
  if {[llength $path] == 0} {
    puts $report "slack\t$name\tnone"
  } else {
    puts $report "slack\t$name\t[format %.1f [get_property [lindex $path 0] slack]]"
  }
}
close $report
