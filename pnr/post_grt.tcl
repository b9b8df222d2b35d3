# Slew and load repair after the timing repair of the global route step
# Each repair is followed by legal placement and the incremental route of the nets it moved, as the
# flow does after its own repairs.
proc pnr_repair_limits {} {
  repair_design -slew_margin $::env(SLEW_MARGIN) -cap_margin $::env(CAP_MARGIN) -verbose
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}

estimate_parasitics -global_routing
pnr_repair_limits

# Resizing a hold buffer for slew can take back some of the delay it was added for. Hold is repaired
# again only if an end misses the margin after the slew repair, because the repair also pads ends
# that meet it, with buffers that lengthen input paths and take setup slack.
if {[worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
  pnr_repair_limits
}

check_placement -verbose
report_check_types -max_slew -max_capacitance -max_fanout -violators
