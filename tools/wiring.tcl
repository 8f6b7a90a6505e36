# ============================================================================
# wiring.tcl : open and dangling wire count after routing
# ============================================================================

set channel [open [file join $::env(REPORTS_DIR) 5_wiring.rpt] w]
puts $channel "wiring faults [check_wiring]"
close $channel
