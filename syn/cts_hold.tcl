# =============================================================================
# cts_hold.tcl
# Hold-buffer limit of repair_timing
# =============================================================================

# Sourced before the clock tree and global route steps (PRE_CTS_TCL,
# PRE_GLOBAL_ROUTE_TCL). Both call repair_timing through the flow's helper,
# which has no setting for the buffer limit, so the helper is wrapped to pass
# one
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent $::env(CGN_HOLD_BUFFER_PERCENT) {*}$args
}
