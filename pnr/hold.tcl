# ============================================================================
# hold.tcl : hold repair without the buffer cap
# ============================================================================

# Unit ports are timed against the ideal clock edge while the registers and
# macros behind them see the latency of the clock tree, so an input that
# reaches a register directly misses hold by about that latency. The default
# cap of one buffer per five instances stops the repair on units with wide
# registered inputs, so it runs again here without the cap.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
