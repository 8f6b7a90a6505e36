# ============================================================================
# vmd.sdc : clock and port constraints
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# The layout flow sets VMD_LAYOUT, synthesis does not
set layout [expr {[info exists ::env(VMD_LAYOUT)] && $::env(VMD_LAYOUT) == 1}]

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

# The register beyond a port sits on the same clock tree as the registers of
# the unit, so its clock arrives about as late as theirs. The unit layouts
# measured 90 to 500 ps of tree at the slow corner and about 40% less at the
# fast one, more than one latency value can cover. In layout the port delays
# therefore count from the clock pin of one flop of the unit (the first by
# name), which carries the routed tree at each corner. Timed from the ideal
# edge instead, every input that reached a register missed hold by the whole
# latency and was padded with hold buffers.
#
# Synthesis reads these lines before it has any flop, and times the ports on
# a virtual clock, which its layout estimate places on the registers' tree.
# It gets no latency, because one in the constraints would replace that
# estimate of the tree with the given value.
if {$layout} {
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[string match */CLK $name]} {
      lappend flop_clocks $name
    }
  }
  set port_clock     clk
  set port_reference [list -reference_pin [get_pins [lindex [lsort -dictionary $flop_clocks] 0]]]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock     clk_ports
  set port_reference {}
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock $port_clock {*}$port_reference -max $input_delay_max  $data_inputs
set_input_delay  -clock $port_clock {*}$port_reference -min $input_delay_min  $data_inputs
set_output_delay -clock $port_clock {*}$port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock $port_clock {*}$port_reference -min $output_delay_min [all_outputs]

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
set_input_delay -clock $port_clock {*}$port_reference -max $input_delay_max [get_ports rst_n]
set_input_delay -clock $port_clock {*}$port_reference -min $input_delay_min [get_ports rst_n]

# The reset drives every control register through one net that has no buffers
# until placement, so its paths are not timed in synthesis. The placer buffers
# the net before any timing repair of the layout.
if {!$layout} {
  set_false_path -from [get_ports rst_n]
}
