+incdir+.
vmd_ram_1rw.v
vmd_ram_1r1w.v
vmd_fifo.v
vmd_rr_arb.v
vmd_regs.v
vmd_desc_engine.v
vmd_dma.v
vmd_list_streamer.v
vmd_gather_sched.v
vmd_atom_store.v
vmd_kernel_lane.v
vmd_force_pipe.v
vmd_accum_bank.v
vmd_scatter.v
vmd_halo_import.v
vmd_reduce.v
vmd_dma_rd.v
vmd_dma_clients.v
vmd_dma_wr.v
vmd_gather_sched_window.v
vmd_gather_sched_bank.v
vmd_pipe_delay.v
vmd_pipe_geom.v
vmd_kernel_lane_step.v
vmd_type_table.v
vmd_pipe_kmul.v
vmd_pipe_lanesum.v
vmd_pipe_force.v
vmd_pipe_virial.v
vmd_pipe_acc64.v
vmd_pipe_groups.v
vmd_pipe_isum.v
vmd_desc_engine_fetch.v
vmd_desc_engine_runset.v
vmd_desc_engine_errmap.v
vmd_desc_engine_runs.v
vmd_desc_engine_jobs.v
vmd_desc_engine_seq.v
vmd_list_streamer_parse.v
vmd_list_streamer_deal.v
vmd_jfifo.v
vmd_top.v
vmd_list_builder.v
vmd_list_builder_walk.v
vmd_list_builder_cells.v
vmd_list_builder_chunks.v
vmd_list_builder_filter.v
vmd_list_builder_lane.v
vmd_list_builder_pack.v
vmd_list_builder_excl.v
vmd_list_builder_out.v
vmd_spread.v
vmd_spread_read.v
vmd_spread_out.v
vmd_spread_calc.v
vmd_spread_weights.v
vmd_spread_prod.v
vmd_spread_remainder.v
