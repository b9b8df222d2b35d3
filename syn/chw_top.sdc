# Clocks, port delays and crossing limits of the array, and of each unit that synthesis or layout takes on its own top

# Periods in ps
# The mesh period is 600 MHz rounded down to a whole picosecond, so the clock is never slower than stated.
set mesh_period 1666
set core_period 2500
set host_period 2500

# Setup uncertainty in ps for each clock's jitter, in synthesis and in layout alike
set setup_uncertainty 30

# Port budgets in ps or as shares of the port's clock period
# Logic outside the array takes at most a fifth of the period before an input and after an output.
# At the least an input may change right at the edge, and a register outside needs no time after
# it, so both minimum delays are zero and hold is checked from the edge.
set input_max_share 0.2
set input_min_delay 0
set output_max_share 0.2
set output_min_delay 0

# current_design gives a name in OpenROAD and an object in synthesis
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

# Domains of each top
# A domain is {clock period clock_port port_patterns}. A port goes to the first domain with a pattern
# that fits its name, and the last domain takes every other port. Reset inputs of the array that
# reach only a reset synchronizer are listed in async_resets, and a tile's ports toward its
# neighbours in neighbour_ports.
set async_resets {}
set neighbour_ports {}
switch -- $design {
  chw_router {
    set domains [list [list clk_mesh $mesh_period clk {*}]]
  }
  chw_barrier_node -
  chw_barrier_root {
    set domains [list [list clk_mesh $mesh_period clk_mesh {*}]]
  }
  chw_barrier_leaf {
    # Synthesized alone only for its timing abstract, which the boundary check reads
    set domains [list \
        [list clk_core $core_period clk_core {rst_core_n core_leaf_* leaf_core_*}] \
        [list clk_mesh $mesh_period clk_mesh {*}]]
  }
  chw_core {
    set domains [list [list clk_core $core_period clk {*}]]
    # In the array every input of the core leaves a register of the tile on the same core clock,
    # or crosses from the mesh clock where hold is not checked, and the array's layout checks hold
    # at the core's pins through its abstract. The hard block therefore takes its inputs to change
    # no earlier than 400 ps after the edge, a little less than its own clock tree's latency (about
    # 480 to 520 ps), so that its hold repair does not pad the inputs and spend the crossings' time.
    set input_min_delay 400
  }
  chw_tile {
    # The raw resets keep the delays of their domains, so the tile's abstract has recovery arcs at
    # their pins, and the array's limits on its resets reach the reset synchronizer and the reset
    # stage inside the tile. Only their removal is left out (unchecked_resets below).
    set domains [list \
        [list clk_core $core_period clk_core {rst_core_n tile_core_in_reset}] \
        [list clk_mesh $mesh_period clk_mesh {*}]]
    set unchecked_resets {rst_core_n rst_mesh_n}
    # Every link and barrier wire of a tile runs from a register of one tile to a register of its
    # neighbour, or of the host's logic at tile (0,0), and the array's layout times each such path
    # whole. The hardened tile must close wherever it is placed, so these ports get budgets that
    # two tiles share (Tile ports toward the neighbours, below).
    set neighbour_ports {link_* parent_node_* node_parent_* node_child_* east_node_* north_node_*}
  }
  chw_ni {
    # The host-role ports face the participant side, which is a core in the core role
    set domains [list \
        [list clk_mesh $mesh_period clk_mesh {ni_host_draining}] \
        [list clk_core $core_period clk_core \
            {rst_core_n ni_core_* core_ni_* host_ni_* ni_host_*}] \
        [list clk_mesh $mesh_period clk_mesh {*}]]
  }
  chw_host_if {
    # The array status inputs are asynchronous and are synchronized inside, so the mesh clock
    # stands in for their sources.
    set domains [list \
        [list clk_mesh $mesh_period clk_mesh \
            {rst_mesh_n mesh_reset_pin_n host_root_* root_host_* mesh_host_errors* mesh_host_reopening
             ni_host_draining array_host_*}] \
        [list clk_host $host_period clk_host {*}]]
  }
  chw_top {
    set domains [list [list clk_mesh $mesh_period clk_mesh {rst_mesh_n}]]
    set core_count [llength [get_ports {clk_core[*]}]]
    for {set core 0} {$core < $core_count} {incr core} {
      lappend domains [list clk_core_$core $core_period "clk_core\[$core\]" [list "rst_core_n\[$core\]"]]
    }
    lappend domains [list clk_host $host_period clk_host {*}]
    set async_resets {rst_host_n rst_core_n*}
    set staged_resets {rst_mesh_n}
    set unchecked_resets {rst_mesh_n}
  }
  default {
    error "chw_top.sdc: no constraints for the top $design"
  }
}

# Clocks
set clock_ports {}
set clocks {}
foreach domain $domains {
  lassign $domain clock period clock_port
  if {[lsearch -exact $clocks $clock] < 0} {
    create_clock -name $clock -period $period [get_ports $clock_port]
    lappend clocks $clock
    lappend clock_ports $clock_port
    set clock_period($clock) $period
    set_clock_uncertainty -setup $setup_uncertainty [get_clocks $clock]
  }
}

# Tile ports toward the neighbours
# Every tile of the array is the same hard block, so the register at the far end of a link or
# barrier wire sits behind the same tree as the tile's own register at the near end. Each such
# port is therefore timed from the clock's arrival at its own register (-reference_pin): an input
# from the first register that it feeds, an output from the register that drives it. That arrival
# is the tree's at each corner, and hold and setup at these ports follow the tree at both corners.
# The array's layout times each such path whole, through both tiles at the same corner.
#
# The router sits in the tile's south-west corner, so the north and east links (the first two
# slices of each link bus) cross the tile before they leave it, and the south and west links
# leave it at once. A link leaves through one of each kind, so outside logic takes 30% of the
# period at a north or east port and 70% at a south or west port, and the two tiles' shares of one
# link add up to the period. A barrier wire runs between the tiles along a row or down column 0,
# for which the array keeps 30% of the period. The tile takes 20% at a barrier output, which
# leaves a register, and 50% at a barrier input, which passes the node's logic (a release clears
# the NI's counts). Hold needs the data to stay until the far register's edge, so both minimum
# delays are zero.
proc neighbour_share {name direction widths} {
  if {[regexp {^(link_[a-z_]+)\[([0-9]+)\]$} $name -> port bit]} {
    set link [expr {$bit / ([dict get $widths $port] / 4)}]
    return [lindex {0.3 0.3 0.7 0.7} $link]
  }
  return [expr {$direction eq "output" ? 0.8 : 0.5}]
}

# Synthesis counts a port delay on a real clock from the clock's source, ahead of the tree that its
# estimate puts behind every register, and one on a virtual clock from the edge at the registers. So
# a synthesis run takes these budgets on a virtual copy of the mesh clock. Layout has the real tree,
# and its settings set CHW_PORT_REFERENCE_PINS, which times each port from its register instead.
set port_reference_pins [expr {[info exists ::env(CHW_PORT_REFERENCE_PINS)] &&
                               $::env(CHW_PORT_REFERENCE_PINS) == 1}]

# Clock pin of the register behind a port
proc neighbour_register_clock {port direction} {
  if {$direction eq "input"} {
    set ends [get_fanout -from $port -endpoints_only -flat]
  } else {
    set ends [get_fanin -to $port -startpoints_only -flat]
  }
  foreach end $ends {
    foreach pin [get_pins -quiet -of_objects [get_cells -quiet -of_objects $end]] {
      if {[get_property $pin direction] eq "input" && [get_property $pin is_clock]} {
        return $pin
      }
    }
  }
  error "chw_top.sdc: no register behind the port [get_full_name $port]"
}

if {[llength $neighbour_ports] > 0} {
  if {!$port_reference_pins} {
    create_clock -name clk_mesh_neighbour -period $mesh_period
    set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_mesh_neighbour]
  }
  set widths {}
  foreach port [concat [all_inputs] [all_outputs]] {
    if {[regexp {^(link_[a-z_]+)\[[0-9]+\]$} [get_full_name $port] -> bus]} {
      dict incr widths $bus
    }
  }
  foreach direction {input output} {
    foreach port [all_${direction}s] {
      set name [get_full_name $port]
      foreach pattern $neighbour_ports {
        if {[string match $pattern $name]} {
          set share [neighbour_share $name $direction $widths]
          if {$port_reference_pins} {
            set clock [list -clock clk_mesh -reference_pin [neighbour_register_clock $port $direction]]
          } else {
            set clock [list -clock clk_mesh_neighbour]
          }
          set_${direction}_delay -max [expr {$share * $mesh_period}] {*}$clock $port
          set_${direction}_delay -min 0 {*}$clock $port
          set assigned_port($name) clk_mesh
          break
        }
      }
    }
  }
}

# Port delays
foreach domain $domains {
  lassign $domain clock period clock_port patterns
  foreach direction {input output} {
    set ports {}
    foreach port [all_${direction}s] {
      set name [get_full_name $port]
      if {[lsearch -exact $clock_ports $name] >= 0 || [info exists assigned_port($name)]} {
        continue
      }
      foreach pattern $patterns {
        if {$name eq $pattern || [string match $pattern $name]} {
          lappend ports $port
          set assigned_port($name) $clock
          break
        }
      }
    }
    if {[llength $ports] > 0} {
      set_${direction}_delay -max [expr {[set ${direction}_max_share] * $period}] -clock $clock $ports
      set_${direction}_delay -min [set ${direction}_min_delay] -clock $clock $ports
    }
  }
}

# Clock domain crossings
# Every clock is asynchronous to the others. The groups are declared with -allow_paths, because
# OpenROAD drops a set_max_delay between clocks of asynchronous groups, and the limits below must hold.
set group_options {}
foreach clock $clocks {
  if {$clock eq "clk_mesh" && [llength [get_clocks -quiet clk_mesh_neighbour]] > 0} {
    lappend group_options -group [get_clocks {clk_mesh clk_mesh_neighbour}]
  } else {
    lappend group_options -group [get_clocks $clock]
  }
}
if {[llength $clocks] > 1} {
  set_clock_groups -asynchronous -allow_paths {*}$group_options
}

# Mesh and core or host
# Every path between the mesh and a core or the host enters a two-flop synchronizer (Gray pointers,
# handshake requests and acknowledgements, reset indications) or is bundled data that its sender holds
# still until the synchronized request is seen (FIFO storage, handshake records). We limit each such path
# to the shorter of the two periods, without clock latency, so a Gray pointer never has two bits in
# flight at one destination edge and the bundled data settles before its request is seen.
# -ignore_clock_latency is OpenROAD's form of -datapath_only. Hold is not checked across the crossings,
# because the receiving flop of a synchronizer may go metastable anyway and bundled data is held still.
set crossing_reason "crossing into a two-flop synchronizer or bundled data held until its request is synchronized"
if {[lsearch -exact $clocks clk_mesh] >= 0} {
  foreach clock $clocks {
    if {$clock eq "clk_mesh"} {
      continue
    }
    set limit [expr {min($clock_period($clock), $mesh_period)}]
    set_max_delay $limit -ignore_clock_latency -comment $crossing_reason \
        -from [get_clocks $clock] -to [get_clocks clk_mesh]
    set_max_delay $limit -ignore_clock_latency -comment $crossing_reason \
        -from [get_clocks clk_mesh] -to [get_clocks $clock]
    set_false_path -hold -comment $crossing_reason -from [get_clocks $clock] -to [get_clocks clk_mesh]
    set_false_path -hold -comment $crossing_reason -from [get_clocks clk_mesh] -to [get_clocks $clock]
  }
}

# Host and cores
# The only paths between the host and a core are the array reset, from a host flop to the core's
# reset synchronizer, and the core's reset state, from a core flop to a synchronizer in the host
# interface. Both get the same limit as the mesh crossings, for the same reason. There is no path
# between two cores, and such a path would be timed on the clock edges.
set reset_crossing_reason "array reset into a core's reset synchronizer, or a core's reset state into the host's synchronizer"
if {[lsearch -exact $clocks clk_host] >= 0} {
  foreach clock $clocks {
    if {![string match clk_core* $clock]} {
      continue
    }
    set limit [expr {min($clock_period($clock), $host_period)}]
    set_max_delay $limit -ignore_clock_latency -comment $reset_crossing_reason \
        -from [get_clocks $clock] -to [get_clocks clk_host]
    set_max_delay $limit -ignore_clock_latency -comment $reset_crossing_reason \
        -from [get_clocks clk_host] -to [get_clocks $clock]
    set_false_path -hold -comment $reset_crossing_reason -from [get_clocks $clock] -to [get_clocks clk_host]
    set_false_path -hold -comment $reset_crossing_reason -from [get_clocks clk_host] -to [get_clocks $clock]
  }
}

# Reset inputs
# A raw host or core reset input of the array reaches only the asynchronous clear pins of its
# domain's reset synchronizer, which asserts the reset at once and releases it two clock edges
# later, so the path needs no timing. The port delays above stay for the tools that need them.
if {[llength $async_resets] > 0} {
  set_false_path -comment "asynchronous reset into a reset synchronizer" \
      -from [get_ports $async_resets]
}

# A raw reset of a tile, and the array's raw mesh reset, clears a reset synchronizer, whose first
# flop takes a constant and whose second flop waits out a metastable first one, or a mesh reset
# stage, whose data input is still low at the release, and the array's also enters a status
# synchronizer of the host interface. A release right at a clock edge is therefore harmless, and
# removal (hold) is not checked. With it checked, the hold repair would pad the raw mesh reset by
# about the clock tree's latency and take that much of the array's bound below.
set removal_reason "removal at a reset synchronizer, or at a stage whose data input holds the reset"
if {[info exists unchecked_resets]} {
  set_false_path -hold -comment $removal_reason -from [get_ports $unchecked_resets]
}

# The raw mesh reset of the array also clears the reset stage of every tile and of the logic beside
# the tiles. A stage takes the central synchronizer's output as data, which stays low for two mesh
# edges after the release, so each stage's clear must be released within two mesh periods of the
# synchronizer's, wherever the stage is placed. A tile's stage is reached through the recovery arc
# at the tile's rst_mesh_n pin.
if {[info exists staged_resets]} {
  set_max_delay [expr {2 * $mesh_period}] -ignore_clock_latency \
      -comment "raw mesh reset into the reset stages, released within two mesh periods" \
      -from [get_ports $staged_resets]
}
