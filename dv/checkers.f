checkers/vmd_fifo_chk.sv
checkers/vmd_rr_arb_chk.sv
checkers/vmd_ram_1rw_chk.sv
checkers/vmd_ram_1r1w_chk.sv
checkers/vmd_regs_chk.sv
checkers/vmd_atom_store_chk.sv
checkers/vmd_dma_chk.sv
checkers/vmd_dma_rd_chk.sv
checkers/vmd_dma_clients_chk.sv
checkers/vmd_dma_wr_chk.sv
checkers/vmd_gather_sched_chk.sv
checkers/vmd_gather_sched_window_chk.sv
checkers/vmd_gather_sched_bank_chk.sv
checkers/vmd_binds.sv
checkers/vmd_force_pipe_chk.sv
checkers/vmd_pipe_delay_chk.sv
checkers/vmd_pipe_geom_chk.sv
checkers/vmd_kernel_lane_chk.sv
checkers/vmd_kernel_lane_step_chk.sv
checkers/vmd_type_table_chk.sv
checkers/vmd_pipe_kmul_chk.sv
checkers/vmd_pipe_lanesum_chk.sv
checkers/vmd_pipe_force_chk.sv
checkers/vmd_pipe_virial_chk.sv
checkers/vmd_pipe_acc64_chk.sv
checkers/vmd_pipe_isum_chk.sv
checkers/vmd_pipe_groups_chk.sv
checkers/vmd_scatter_chk.sv
checkers/vmd_accum_bank_chk.sv
checkers/vmd_reduce_chk.sv
checkers/vmd_desc_engine_chk.sv
checkers/vmd_desc_engine_fetch_chk.sv
checkers/vmd_list_streamer_chk.sv
checkers/vmd_list_streamer_parse_chk.sv
checkers/vmd_list_streamer_deal_chk.sv
checkers/vmd_jfifo_chk.sv
checkers/vmd_desc_engine_runset_chk.sv
checkers/vmd_accum_bank_formal_chk.sv
checkers/vmd_halo_import_chk.sv
checkers/vmd_list_builder_chk.sv
checkers/vmd_list_builder_filter_chk.sv
checkers/vmd_list_builder_lane_chk.sv
checkers/vmd_list_builder_pack_chk.sv
checkers/vmd_list_builder_walk_chk.sv
checkers/vmd_list_builder_chunks_chk.sv
checkers/vmd_spread_chk.sv
checkers/vmd_spread_calc_chk.sv
checkers/vmd_groups_chk.sv
