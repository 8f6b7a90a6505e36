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
# Design
# ----------------------------------------------------------------------------
# Synthesis names the design in SYNTH_TOP and the layout flow in DESIGN_NAME.
# Any other name than vmd_top is one unit of the block.
if {$layout} {
  set design $::env(DESIGN_NAME)
} else {
  set design $::env(SYNTH_TOP)
}
set is_unit [expr {$design ne "vmd_top"}]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The ports of vmd_top face registers of the same clock in the interconnect.
# The maximum delays leave that register's clock-to-output or setup (under
# 100 ps at the slow corner) and the wire and buffers to the block edge a
# fifth of the period.
set interconnect_ports {m_axi_* s_axil_* m_axis_grid_* irq}
set input_delay_max  500
set output_delay_max 500

# The earliest input comes from a register right at the edge with no wire,
# whose clock-to-output at the fast corner is about 35 ps.
set input_delay_min  35

# The interconnect register needs up to 30 ps of hold at the fast corner, and
# no wire is counted to cover it.
set output_delay_min -30

# A net between two units is split at a time s after the clock: the driving
# unit sees an output delay of the period less s and every receiving unit an
# input delay of s. A path through any number of units then fits the period.
# Most nets leave a register and take the default split, and the nets below
# take later ones. A row gives the net of vmd_top, its split and the ports of
# its driver and of every receiver. A net that passes logic of vmd_top has one
# row on each side, the receivers' split later by that logic's budget.
set split_default 500
set split_nets {}

proc split_net {net time ports} {
  lappend ::split_nets [list $net $time $ports]
}

# Unit outputs guarantee the earliest arrival that unit inputs assume
set unit_output_delay_min [expr {-$input_delay_min}]

# Valid, ready and done signals gated by the drain of the engine or of the
# list builder, which passes through the unit within the cycle
split_net aload_done          950  {vmd_dma.aload_done vmd_desc_engine.aload_done}
split_net aload_req_ready     900  {vmd_dma.aload_req_ready vmd_desc_engine.aload_req_ready}
split_net atom_wr_valid       950  {vmd_dma.atom_wr_valid vmd_atom_store.atom_wr_valid}
split_net bld_rd_valid        850  {vmd_list_builder.bld_rd_valid vmd_atom_store.bld_rd_valid}
split_net brd_ready           950  {vmd_list_builder.brd_ready vmd_dma.brd_ready}
split_net brd_req_ready       800  {vmd_dma.brd_req_ready vmd_list_builder.brd_req_ready}
split_net brd_req_valid      1100  {vmd_list_builder.brd_req_valid vmd_dma.brd_req_valid}
split_net brd_valid          1200  {vmd_dma.brd_valid vmd_list_builder.brd_valid}
split_net bwr_data_ready      900  {vmd_dma.bwr_data_ready vmd_list_builder.bwr_data_ready}
split_net bwr_req_ready       900  {vmd_dma.bwr_req_ready vmd_list_builder.bwr_req_ready}
split_net bwr_req_valid       950  {vmd_list_builder.bwr_req_valid vmd_dma.bwr_req_valid}
split_net desc_valid          900  {vmd_dma.desc_valid vmd_desc_engine.desc_valid}
split_net dfetch_req_ready    800  {vmd_dma.dfetch_req_ready vmd_desc_engine.dfetch_req_ready}
split_net hidx_ready          850  {vmd_halo_import.idx_ready vmd_dma.hidx_ready}
split_net hidx_req_ready      800  {vmd_dma.hidx_req_ready vmd_halo_import.idx_req_ready}
split_net hidx_req_valid      850  {vmd_halo_import.idx_req_valid vmd_dma.hidx_req_valid}
split_net hidx_valid         1200  {vmd_dma.hidx_valid vmd_halo_import.idx_valid}
split_net hrec_ready          850  {vmd_halo_import.rec_ready vmd_dma.hrec_ready}
split_net hrec_req_ready      800  {vmd_dma.hrec_req_ready vmd_halo_import.rec_req_ready}
split_net hrec_req_valid      800  {vmd_halo_import.rec_req_valid vmd_dma.hrec_req_valid}
split_net hrec_valid          950  {vmd_dma.hrec_valid vmd_halo_import.rec_valid}
split_net imp_valid           750  {vmd_halo_import.add_valid vmd_scatter.imp_valid}
split_net list_ready          850  {vmd_list_streamer.list_ready vmd_dma.list_ready}
split_net list_req_ready      800  {vmd_dma.list_req_ready vmd_desc_engine.list_req_ready}
split_net list_valid         1250  {vmd_dma.list_valid vmd_list_streamer.list_valid}
split_net run_accept          950  {vmd_list_streamer.run_accept vmd_gather_sched.run_accept}
split_net run_ready           850  {vmd_list_streamer.run_ready vmd_desc_engine.run_ready}
split_net store_done         1200  {vmd_dma.store_done vmd_desc_engine.store_done}
split_net store_req_ready    1000  {vmd_dma.store_req_ready vmd_desc_engine.store_req_ready}
split_net table_wr_valid     1250  {vmd_dma.table_wr_valid vmd_force_pipe.table_wr_valid}
split_net tag_busy            750  {vmd_gather_sched.tag_busy vmd_desc_engine.tag_busy}
split_net tag_issue_done      800  {vmd_gather_sched.tag_issue_done vmd_desc_engine.tag_issue_done}
split_net tload_done          950  {vmd_dma.tload_done vmd_desc_engine.tload_done}
split_net tload_req_ready     850  {vmd_dma.tload_req_ready vmd_desc_engine.tload_req_ready}
split_net type_wr_valid      1000  {vmd_dma.type_wr_valid vmd_force_pipe.type_wr_valid}
split_net yload_done          950  {vmd_dma.yload_done vmd_desc_engine.yload_done}
split_net yload_req_ready     900  {vmd_dma.yload_req_ready vmd_desc_engine.yload_req_ready}

# Valid, done and idle signals gated by the reset, which passes through the
# unit within the cycle. The unit layouts gave them 600 to 650 ps.
split_net bwr_data_valid      750  {vmd_list_builder.bwr_data_valid vmd_dma.bwr_data_valid}
split_net imp_done            750  {vmd_halo_import.done vmd_desc_engine.imp_done}
split_net imp_err_valid       750  {vmd_halo_import.err_valid vmd_desc_engine.imp_err_valid}
split_net itot_valid          750  {vmd_force_pipe.itot_valid vmd_scatter.itot_valid}
split_net lb_done             750  {vmd_list_builder.done vmd_desc_engine.lb_done}
split_net lb_err_valid        750  {vmd_list_builder.err_valid vmd_desc_engine.lb_err_valid}
split_net list_err_valid      750  {vmd_list_streamer.list_err_valid vmd_desc_engine.list_err_valid}
split_net spr_job_ready       750  {vmd_spread.job_ready vmd_desc_engine.spr_job_ready}
split_net stream_idle         750  {vmd_list_streamer.stream_idle vmd_desc_engine.stream_idle}

# Feed-throughs of other inputs
split_net fifo_pop           1200  {vmd_gather_sched.fifo_pop vmd_list_streamer.fifo_pop}
split_net spr_abort           650  {vmd_desc_engine.spr_abort vmd_spread.abort}
split_net spr_job_valid       750  {vmd_desc_engine.spr_job_valid vmd_spread.job_valid}
split_net spr_rd_valid        650  {vmd_spread.rd_valid vmd_atom_store.spr_rd_valid}

# Outputs behind a read multiplexer or other logic after their register
split_net bank_pos            550  {vmd_atom_store.bank_pos vmd_list_builder.bank_pos}
split_net bank_rec            550  {vmd_atom_store.bank_rec vmd_spread.bank_rec}
split_net brd_data            700  {vmd_dma.brd_data vmd_list_builder.brd_data}
split_net bwr_data            600  {vmd_list_builder.bwr_data vmd_dma.bwr_data}
split_net bwr_strb            750  {vmd_list_builder.bwr_strb vmd_dma.bwr_strb}
split_net desc_data           550  {vmd_dma.desc_data vmd_desc_engine.desc_data}
split_net hidx_data           700  {vmd_dma.hidx_data vmd_halo_import.idx_data}
split_net hrec_data           750  {vmd_dma.hrec_data vmd_halo_import.rec_data}
split_net hrec_err            750  {vmd_dma.hrec_err vmd_halo_import.rec_err}
split_net imp_ready          1000  {vmd_scatter.imp_ready vmd_halo_import.add_ready}
split_net itot_con            600  {vmd_force_pipe.itot_con vmd_scatter.itot_con}
split_net itot_ready         1000  {vmd_scatter.itot_ready vmd_force_pipe.itot_ready}
split_net lb_idle             900  {vmd_list_builder.idle vmd_desc_engine.lb_idle}
split_net list_data           700  {vmd_dma.list_data vmd_list_streamer.list_data}
split_net scatter_idle        700  {vmd_scatter.scatter_idle vmd_desc_engine.scatter_idle}
split_net spr_idle            700  {vmd_spread.idle vmd_desc_engine.spr_idle}
split_net table_wr_data       550  {vmd_dma.table_wr_data vmd_force_pipe.table_wr_data}
split_net type_wr_data        750  {vmd_dma.type_wr_data vmd_force_pipe.type_wr_data}

# Through the store data select of vmd_top (200 ps for the select and the
# fan-out of gdata_valid), its ready gate and the pop and flag gates (100 ps)
split_net scatter_sdata_data 1250  {vmd_scatter.sdata_data}
split_net scatter_sdata_strb 1250  {vmd_scatter.sdata_strb}
split_net sdata_data         1450  {vmd_dma.sdata_data}
split_net sdata_strb         1450  {vmd_dma.sdata_strb}
split_net scatter_sdata_valid 800  {vmd_scatter.sdata_valid}
split_net sdata_valid         900  {vmd_dma.sdata_valid}
split_net sdata_ready         900  {vmd_dma.sdata_ready vmd_reduce.gdata_ready}
split_net scatter_sdata_ready 1000 {vmd_scatter.sdata_ready}
split_net itot_pop           1100  {vmd_gather_sched.itot_pop}
split_net flag_set            600  {vmd_regs.flag_clamp_set vmd_regs.flag_sat_set}

# ----------------------------------------------------------------------------
# Port clock
# ----------------------------------------------------------------------------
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

# ----------------------------------------------------------------------------
# Data ports
# ----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -clock $port_clock {*}$port_reference -max $input_delay_max  $data_inputs
set_input_delay  -clock $port_clock {*}$port_reference -min $input_delay_min  $data_inputs
set_output_delay -clock $port_clock {*}$port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock $port_clock {*}$port_reference -min $output_delay_min [all_outputs]

# Unit ports
if {$is_unit} {
  set outer         [get_ports -quiet $interconnect_ports]
  set unit_inputs   [delete_from_list $data_inputs $outer]
  set unit_outputs  [delete_from_list [all_outputs] $outer]
  set unit_late_max [expr {$clock_period - $split_default}]

  set_input_delay  -clock $port_clock {*}$port_reference -max $split_default $unit_inputs
  set_output_delay -clock $port_clock {*}$port_reference -max $unit_late_max $unit_outputs
  set_output_delay -clock $port_clock {*}$port_reference -min $unit_output_delay_min $unit_outputs

  foreach row $split_nets {
    lassign $row net time ports
    foreach end $ports {
      lassign [split $end .] module name
      if {$module ne $design} {
        continue
      }
      set port [get_ports -quiet $name]
      if {[llength $port] == 0} {
        error "$design has no port $name"
      }
      if {[get_property [lindex $port 0] direction] eq "input"} {
        set_input_delay -clock $port_clock {*}$port_reference -max $time $port
      } else {
        set_output_delay -clock $port_clock {*}$port_reference -max [expr {$clock_period - $time}] $port
      }
    }
  }

  # Wire between units: outputs drive 10 fF, about 60 um of route and the
  # input buffer of the neighbour, and inputs come from a BUFx2, the port
  # buffer that the layout places.
  set_load 10 $unit_outputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
}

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
