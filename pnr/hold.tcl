# ============================================================================
# hold.tcl : hold repair without the buffer cap
# ============================================================================

# The flow's hold repair stops at one buffer for every five instances and
# leaves the remaining violations in place. It runs again here without the
# cap, so that a unit whose short paths need more buffers than that still
# ends with no hold violation.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
