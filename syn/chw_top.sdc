# Clocks, port delays and crossing limits of the array, and of each unit on its own top

# Periods in ps
# The mesh period is 600 MHz rounded down to a whole picosecond, so the clock is never slower than stated.
set mesh_period 1666
set core_period 2500
set host_period 2500

# Logic outside a port takes this share of the period, and a port may change right after the edge
set port_share 0.2
set port_hold_delay 0

# current_design gives a name in OpenROAD and an object in synthesis
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

# Domains of each top
# A domain is {clock period clock_port port_patterns}. A port goes to the first domain with a pattern
# that fits its name, and the last domain takes every other port.
switch -- $design {
  chw_router {
    set domains [list [list clk_mesh $mesh_period clk {*}]]
  }
  chw_barrier_node -
  chw_barrier_root {
    set domains [list [list clk_mesh $mesh_period clk_mesh {*}]]
  }
  chw_core {
    set domains [list [list clk_core $core_period clk {*}]]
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
            {rst_mesh_n host_root_* root_host_* mesh_host_errors* ni_host_draining array_host_*}] \
        [list clk_host $host_period clk_host {*}]]
  }
  chw_top {
    set domains [list [list clk_mesh $mesh_period clk_mesh {rst_mesh_n}]]
    set core_count [llength [get_ports {clk_core[*]}]]
    for {set core 0} {$core < $core_count} {incr core} {
      lappend domains [list clk_core_$core $core_period "clk_core\[$core\]" [list "rst_core_n\[$core\]"]]
    }
    lappend domains [list clk_host $host_period clk_host {*}]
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
      set_${direction}_delay -max [expr {$port_share * $period}] -clock $clock $ports
      set_${direction}_delay -min $port_hold_delay -clock $clock $ports
    }
  }
}

# Clock domain crossings
# Every clock is asynchronous to the others. The groups are declared with -allow_paths, because
# OpenROAD drops a set_max_delay between clocks of asynchronous groups, and the limits below must hold.
set group_options {}
foreach clock $clocks {
  lappend group_options -group [get_clocks $clock]
}
if {[llength $clocks] > 1} {
  set_clock_groups -asynchronous -allow_paths {*}$group_options
}

# Every path between the mesh and a core or the host enters a two-flop synchronizer (Gray pointers,
# handshake requests and acknowledgements, reset indications) or is bundled data that its sender holds
# still until the synchronized request is seen (FIFO storage, handshake records). We limit each such path
# to the shorter of the two periods, without clock latency, so a Gray pointer never has two bits in
# flight at one destination edge and the bundled data settles before its request is seen.
# -ignore_clock_latency is OpenROAD's form of -datapath_only. Hold is not checked across the crossings.
# There is no path between two cores or between a core and the host, so any such path stays timed on the
# clock edges and fails, which shows a crossing without a synchronizer.
if {[lsearch -exact $clocks clk_mesh] >= 0} {
  foreach clock $clocks {
    if {$clock eq "clk_mesh"} {
      continue
    }
    set limit [expr {min($clock_period($clock), $mesh_period)}]
    set_max_delay $limit -ignore_clock_latency -from [get_clocks $clock] -to [get_clocks clk_mesh]
    set_max_delay $limit -ignore_clock_latency -from [get_clocks clk_mesh] -to [get_clocks $clock]
    set_false_path -hold -from [get_clocks $clock] -to [get_clocks clk_mesh]
    set_false_path -hold -from [get_clocks clk_mesh] -to [get_clocks $clock]
  }
}
