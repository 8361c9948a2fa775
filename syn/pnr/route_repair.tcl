# ============================================================================
# route_repair.tcl : Timing repair settings after global routing
# ============================================================================

source [file join [file dirname [info script]] repair.tcl]

# Hold margin of the repair after global routing
if {[info exists ::env(JJ_ROUTE_HOLD_MARGIN)]} {
  set ::env(HOLD_SLACK_MARGIN) $::env(JJ_ROUTE_HOLD_MARGIN)
}
