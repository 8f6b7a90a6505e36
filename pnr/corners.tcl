# ============================================================================
# corners.tcl : worst setup and hold slack per corner
# ============================================================================

# The flow's own reports give the worst slack over all corners together, so
# each corner is reported here on its own, on the routed parasitics.
set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
close [open $report w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -corner $corner -path_delay $delay -format slack_only >> $report
  }
}
