# Timing abstract of one synthesized unit, run by tools/synth.sh as: sta -no_init -exit tools/abstract.tcl
# with the settings in the environment (ABSTRACT_LIBS, ABSTRACT_NETLIST, ABSTRACT_TOP, ABSTRACT_SDC,
# ABSTRACT_OUT)

foreach name {ABSTRACT_LIBS ABSTRACT_NETLIST ABSTRACT_TOP ABSTRACT_SDC ABSTRACT_OUT} {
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

# Ideal clocks and no wire loads. A reset input keeps the pin load of the whole reset net inside,
# which layout will buffer.
write_timing_model -library_name $env(ABSTRACT_TOP)_abstract -cell_name $env(ABSTRACT_TOP) $env(ABSTRACT_OUT)
