# ============================================================================
# vmd.sdc : clock and port constraints
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Data ports
# ----------------------------------------------------------------------------
# Every port, the AXI ports included, faces a register of the same clock in
# the interconnect or in a neighbouring unit. The maximum delays leave that
# register's clock-to-output or setup (under 100 ps at the slow corner) and
# the wire and buffers to the block edge a fifth of the period.
set input_delay_max  500
set output_delay_max 500

# The earliest input comes from a register right at the edge with no wire,
# whose clock-to-output at the fast corner is about 35 ps.
set input_delay_min  35

# The receiving register needs up to 30 ps of hold at the fast corner, and no
# wire is counted to cover it.
set output_delay_min -30

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Fan-out
# ----------------------------------------------------------------------------
# Nets are buffered to 16 loads at most. Without a limit, synthesis leaves
# control nets of a hundred loads on one gate for layout to repair, and its
# timing report is then far from what layout will see.
set_max_fanout 16 [current_design]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n comes from the reset synchronizer of the chip, a register of the same
# clock, and is budgeted like a data input.
set_input_delay -clock clk -max $input_delay_max [get_ports rst_n]
set_input_delay -clock clk -min $input_delay_min [get_ports rst_n]

# The reset drives every control register through one net that has no buffers
# until placement, so its paths are not timed before then. The layout flow
# sets VMD_RESET_TIMED to 1 once the placer has buffered the net.
if {![info exists ::env(VMD_RESET_TIMED)] || $::env(VMD_RESET_TIMED) != 1} {
  set_false_path -from [get_ports rst_n]
}
