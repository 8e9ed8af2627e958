# =============================================================================
# slew_repair.tcl
# Slew and capacitance repair after the last hold repair
# =============================================================================

# Sourced by the flow at the end of global routing. The flow repairs slew and
# capacitance before its hold repair of this step, so a hold buffer it adds
# there is never checked against the limits.
estimate_parasitics -global_routing

repair_design -verbose

# Reroute the nets of new and moved cells
global_route -start_incremental
detailed_placement
global_route -end_incremental

# Hold repair runs again only if the new buffers took hold below its margin.
# Called on a design that meets hold, it still pads every endpoint close to
# the margin, some 800 buffers on this unit.
estimate_parasitics -global_routing

if {[worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold \
    -hold_margin $::env(HOLD_SLACK_MARGIN) \
    -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
    -verbose

  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
}

check_placement -verbose

# Electrical rules as the final report counts them
estimate_parasitics -global_routing
report_check_types -max_slew -max_capacitance -violators
