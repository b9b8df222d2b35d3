# Synthesis of one top at the slow corner, run by tools/synth.sh as: gatesyn tools/synth.tcl NAME VALUE ..

set options [dict create params {} macro_libs {} macro_lefs {} threads 1 dont_use {} keep {} blackboxes {}]
if {[llength $argv] % 2 != 0} {
  error "synth.tcl: options come as name and value pairs"
}
foreach {name value} $argv {
  dict set options [string trimleft $name -] $value
}
foreach name {top sources sdc out cell_libs tech_lef cell_lef rc} {
  if {![dict exists $options $name] || [dict get $options $name] eq ""} {
    error "synth.tcl: option $name is missing"
  }
}
set out [dict get $options out]

# Libraries
# The cell libraries come first, because the first one sets the time unit (ps), and the macros'
# libraries, which are in ns, follow.
foreach lib [concat [dict get $options cell_libs] [dict get $options macro_libs]] {
  read_liberty $lib
}
if {[llength [dict get $options dont_use]] > 0} {
  set_dont_use [dict get $options dont_use]
}
read_lef -tech [dict get $options tech_lef]
read_lef -library [concat [dict get $options cell_lef] [dict get $options macro_lefs]]
flow_source [dict get $options rc]
set_thread_count [dict get $options threads]

# Design
set source_list [dict get $options sources]
set sources {}
set channel [open $source_list r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $channel

set read_options [list -top [dict get $options top]]
foreach assignment [dict get $options params] {
  lappend read_options -parameter $assignment
}
foreach module [dict get $options blackboxes] {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources

# Kept modules are built once for all their places
if {[llength [dict get $options keep]] > 0} {
  set_keep_hierarchy -ports [dict get $options keep]
}

# Registers keep the polarity of the source, so that equivalence checks pair them by name
set_design_rules -same_polarity
read_sdc [dict get $options sdc]

synthesize -stages $out/stages
write_netlist $out/netlist.v

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cell_usage.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt

# Worst setup slack by capturing clock
# Crossing limits count at the clock that captures the path.
set summary [open $out/summary.tsv w]
puts $summary "top\t[dict get $options top]"
puts $summary "params\t[join [dict get $options params] { }]"
set results [open $out/results.txt r]
foreach line [split [read $results] "\n"] {
  if {[regexp {^(cells|registers|area|cpu|peak memory) (.*)$} $line -> name value]} {
    puts $summary "[string map {{ } _} $name]\t$value"
  }
}
close $results

foreach clock [get_clocks *] {
  set name [get_name $clock]
  set report $out/clock_$name.txt
  report_checks -to [get_clocks $name] -path_count 1 > $report
  set channel [open $report r]
  set text [read $channel]
  close $channel
  if {[regexp {Endpoint (\S+), slack (-?[0-9.]+)} $text -> endpoint slack]} {
    puts $summary "slack\t$name\t$slack\t$endpoint"
  } else {
    puts $summary "slack\t$name\tnone\t-"
  }
}
close $summary
