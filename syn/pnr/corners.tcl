# ============================================================================
# corners.tcl : Worst slack of each corner in the final report
# ============================================================================

# The flow's own report gives the worst slack over both corners only
set report [open $::env(REPORTS_DIR)/6_finish.rpt a]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $report [format "corner %s %s worst slack %.2f" $corner $delay \
      [worst_slack -corner $corner -$delay]]
  }
}
close $report
