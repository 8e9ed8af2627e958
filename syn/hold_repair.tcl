# =============================================================================
# hold_repair.tcl
# Hold repair after CTS with a larger buffer allowance
# =============================================================================

# Sourced by the flow after CTS, with HOLD_BUFFER_PERCENT from config.mk
estimate_parasitics -placement

repair_timing -hold \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose

detailed_placement
check_placement -verbose
