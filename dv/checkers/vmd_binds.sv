// ============================================================================
// vmd_binds.sv : bind statements for every checker
// ============================================================================

// Shared primitives
bind vmd_fifo vmd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_vmd_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind vmd_rr_arb vmd_rr_arb_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_vmd_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid),
    .accept     (accept)
);

bind vmd_ram_1rw vmd_ram_1rw_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_vmd_ram_1rw_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .rdata(rdata)
);

bind vmd_ram_1r1w vmd_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_vmd_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

// Memory DMA
bind vmd_dma vmd_dma_chk u_vmd_dma_chk (.*);
bind vmd_dma_rd vmd_dma_rd_chk u_vmd_dma_rd_chk (.*);
bind vmd_dma_clients vmd_dma_clients_chk u_vmd_dma_clients_chk (.*);
bind vmd_dma_wr vmd_dma_wr_chk u_vmd_dma_wr_chk (.*);

// Control and registers
bind vmd_regs vmd_regs_chk u_vmd_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .irq              (irq),
    .ring_size        (ring_size),
    .ring_tail        (ring_tail),
    .ring_tail_write  (ring_tail_write),
    .abort_req        (abort_req),
    .status_abort_busy(status_abort_busy),
    .err_set          (err_set),
    .err_clear        (err_clear),
    .irq_fence_set    (irq_fence_set),
    .irq_abort_set    (irq_abort_set),
    .flag_clamp_set   (flag_clamp_set),
    .flag_sat_set     (flag_sat_set),
    .irq_status       (irq_status_reg),
    .irq_enable       (irq_enable_reg),
    .flags            (flags_reg),
    .aw_full          (aw_full_reg),
    .w_full           (w_full_reg),
    .cnt_clear        (cnt_clear),
    .cnt_busy         (cnt_busy_reg),
    .cnt_run          (cnt_run_reg),
    .cnt_issue        (cnt_issue_reg),
    .cnt_bank         (cnt_bank_reg),
    .cnt_empty        (cnt_empty_reg),
    .cnt_credit       (cnt_credit_reg),
    .gap_max          (gap_max_reg),
    .grid_size        (grid_size),
    .grid_ctrl        (grid_ctrl),
    .home_lo          (home_lo),
    .home_hi          (home_hi),
    .list_cutoff2     (list_cutoff2)
);

// Atom store
bind vmd_atom_store vmd_atom_store_chk #(
    .NUM_PIPES (NUM_PIPES),
    .NUM_BANKS (NUM_BANKS),
    .PIPE_IDX_W(PIPE_IDX_W),
    .ATOM_W    (ATOM_W),
    .ROW_W     (ROW_W),
    .RECS      (RECS_PER_BEAT)
) u_vmd_atom_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .atom_wr_valid(atom_wr_valid),
    .atom_wr_index(atom_wr_index),
    .atom_wr_mask (atom_wr_mask),
    .gather_valid (gather_valid),
    .gather_row   (gather_row),
    .gather_pipe  (gather_pipe),
    .bld_rd_valid (bld_rd_valid),
    .bld_rd_row   (bld_rd_row)
);

// Force pipeline
bind vmd_force_pipe vmd_force_pipe_chk #(
    .LAT       (LAT),
    .GEOM_OUT  (GEOM_OUT),
    .KMUL_OUT  (KMUL_OUT),
    .ENERGY_OUT(ENERGY_OUT),
    .GROUP_OUT (GROUP_OUT)
) u_vmd_force_pipe_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .issue_valid    (issue_valid),
    .issue_meta     (issue_meta),
    .table_wr_valid (table_wr_valid),
    .type_wr_valid  (type_wr_valid),
    .j_valid        (j_valid),
    .j_con          (j_con),
    .itot_valid     (itot_valid),
    .itot_ready     (itot_ready),
    .itot_con       (itot_con),
    .part_energy    (part_energy),
    .part_virial    (part_virial),
    .part_clear     (part_clear),
    .flag_clamp     (flag_clamp),
    .flag_sat       (flag_sat),
    .itot_push      (itot_push),
    .itot_fifo_ready(itot_fifo_ready),
    .itot_count     (itot_count),
    .atom_rec       (atom_rec),
    .run_set0       (run_set0),
    .run_set1       (run_set1),
    .group_sel      (group_sel),
    .group_rd_clear (group_rd_clear),
    .group_clear    (group_clear),
    .group_value    (group_value),
    .lookup         (lookup),
    .lane_ctl_geom  (lane_ctl_geom),
    .lane_energy    (lane_energy),
    .energy_pair    (ctl_energy[0]),
    .energy         (energy),
    .group_add      (group_add_reg),
    .lj_energy_low  (lj_energy_low),
    .lj_energy_high (lj_energy_high),
    .coulomb_energy_low (coulomb_energy_low),
    .coulomb_energy_high(coulomb_energy_high)
);

// The datapath stages have no reset, so their checkers count from the
// reset of the force pipeline or kernel lane around them.
bind vmd_pipe_delay vmd_pipe_delay_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES),
    .RESET (RESET)
) u_vmd_pipe_delay_chk (
    .*,
    .pipe_rst_n(vmd_force_pipe.rst_n)
);
bind vmd_pipe_geom vmd_pipe_geom_chk u_vmd_pipe_geom_chk (
    .*,
    .rst_n(vmd_force_pipe.rst_n)
);
bind vmd_kernel_lane vmd_kernel_lane_chk #(.SEL_W(SEL_W)) u_vmd_kernel_lane_chk (.*);
bind vmd_kernel_lane_step vmd_kernel_lane_step_chk #(
    .BUNDLE_W(BUNDLE_W)
) u_vmd_kernel_lane_step_chk (
    .*,
    .rst_n(vmd_kernel_lane.rst_n)
);
bind vmd_type_table vmd_type_table_chk u_vmd_type_table_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_en   (wr_en),
    .wr_index(wr_index),
    .wr_data (wr_data),
    .rd_en   (rd_en),
    .type_a  (type_a),
    .type_b  (type_b),
    .ntypes  (ntypes),
    .c6      (c6),
    .c12     (c12),
    .ram_read(read_reg)
);
bind vmd_pipe_kmul vmd_pipe_kmul_chk #(.OUT_W(OUT_W)) u_vmd_pipe_kmul_chk (
    .*,
    .rst_n(vmd_force_pipe.rst_n)
);
bind vmd_pipe_lanesum vmd_pipe_lanesum_chk u_vmd_pipe_lanesum_chk (
    .*,
    .rst_n(vmd_force_pipe.rst_n)
);
bind vmd_pipe_force vmd_pipe_force_chk u_vmd_pipe_force_chk (
    .*,
    .rst_n(vmd_force_pipe.rst_n)
);
bind vmd_pipe_virial vmd_pipe_virial_chk u_vmd_pipe_virial_chk (
    .*,
    .rst_n(vmd_force_pipe.rst_n)
);
bind vmd_pipe_acc64 vmd_pipe_acc64_chk u_vmd_pipe_acc64_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .add      (add),
    .add_neg  (add_neg),
    .add_value(add_value),
    .sum      (sum),
    .high_op  (high_op_reg),
    .carry    (carry_reg)
);
bind vmd_pipe_isum vmd_pipe_isum_chk u_vmd_pipe_isum_chk (.*);
bind vmd_pipe_groups vmd_pipe_groups_chk #(
    .SLICE_W(SLICE_W)
) u_vmd_pipe_groups_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .add_pair      (add_pair),
    .lj_low        (lj_low),
    .coulomb_low   (coulomb_low),
    .lj_high       (lj_high),
    .coulomb_high  (coulomb_high),
    .group_sel     (group_sel),
    .group_rd_clear(group_rd_clear),
    .group_clear   (group_clear),
    .group_value   (group_value),
    .high_pair     (high_pair_reg),
    .carry         ({g_energy[1].carry_reg, g_energy[0].carry_reg}),
    .sums          (sums)
);

// Scatter and accumulation
bind vmd_scatter vmd_scatter_chk #(
    .NUM_PIPES(NUM_PIPES),
    .NUM_BANKS(NUM_BANKS)
) u_vmd_scatter_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .j_valid         (j_valid),
    .j_con           (j_con),
    .itot_valid      (itot_valid),
    .itot_ready      (itot_ready),
    .itot_con        (itot_con),
    .credit_return   (credit_return),
    .imp_valid       (imp_valid),
    .imp_ready       (imp_ready),
    .imp_con         (imp_con),
    .sweep_start     (sweep_start),
    .sweep_busy      (sweep_busy),
    .store_start     (store_start),
    .store_first     (store_first),
    .store_count     (store_count),
    .store_clear     (store_clear),
    .store_trailer   (store_trailer),
    .store_busy      (store_busy),
    .sdata_valid     (sdata_valid),
    .sdata_ready     (sdata_ready),
    .sdata_data      (sdata_data),
    .sdata_strb      (sdata_strb),
    .scatter_idle    (scatter_idle),
    .held_valid      (held_valid),
    .imp_held_valid  (imp_held_valid_reg),
    .bank_itot_req   (bank_itot_req),
    .bank_itot_grant (bank_itot_grant),
    .bank_imp_req    (bank_imp_req),
    .bank_imp_grant  (bank_imp_grant),
    .bank_queue_push (bank_queue_push),
    .bank_queue_ready(bank_queue_ready),
    .bank_queue_count(bank_queue_count),
    .bank_upd_valid  (bank_upd_valid),
    .bank_upd_itot   (bank_upd_itot),
    .bank_upd_imp    (bank_upd_imp),
    .bank_store_rd   (bank_store_rd),
    .bank_store_row  (bank_store_row),
    .out_push        (pick_valid_reg),
    .out_fifo_ready  (out_fifo_ready)
);

bind vmd_accum_bank vmd_accum_bank_chk u_vmd_accum_bank_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .upd_valid     (upd_valid),
    .upd_row       (upd_row),
    .upd_data      (upd_data),
    .upd_itot      (upd_itot),
    .credit_return (credit_return),
    .store_rd_en   (store_rd_en),
    .store_rd_row  (store_rd_row),
    .store_rd_clear(store_rd_clear),
    .store_rd_data (store_rd_data),
    .sweep_en      (sweep_en),
    .sweep_row     (sweep_row),
    .idle          (idle),
    .ram_wr_en     (ram_wr_en),
    .ram_wr_addr   (ram_wr_addr),
    .ram_wr_data   (ram_wr_data)
);

// Energy and virial reduction
bind vmd_reduce vmd_reduce_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_vmd_reduce_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .part_energy   (part_energy),
    .part_virial   (part_virial),
    .part_clear    (part_clear),
    .reduce_collect(reduce_collect),
    .reduce_clear  (reduce_clear),
    .reduce_busy   (reduce_busy),
    .trailer       (trailer),
    .energy_total  (energy_total),
    .part_group    (part_group),
    .group_sel     (group_sel),
    .group_rd_clear(group_rd_clear),
    .group_clear   (group_clear),
    .groups_start  (groups_start),
    .groups_clear  (groups_clear),
    .groups_abort  (groups_abort),
    .groups_busy   (groups_busy),
    .gdata_valid   (gdata_valid),
    .gdata_ready   (gdata_ready),
    .gdata_data    (gdata_data)
);

// Gather scheduler
bind vmd_gather_sched vmd_gather_sched_chk #(
    .NUM_PIPES(NUM_PIPES),
    .NUM_BANKS(NUM_BANKS)
) u_vmd_gather_sched_chk (.*);
bind vmd_gather_sched_window vmd_gather_sched_window_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_gather_sched_window_chk (.*);
bind vmd_gather_sched_bank vmd_gather_sched_bank_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_vmd_gather_sched_bank_chk (.*);

// Descriptor engine
bind vmd_desc_engine vmd_desc_engine_chk u_vmd_desc_engine_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .abort_req        (abort_req),
    .ring_head        (ring_head),
    .status_busy      (status_busy),
    .status_abort_busy(status_abort_busy),
    .status_stopped   (status_stopped),
    .status_sweep     (status_sweep),
    .status_runs      (status_runs),
    .err_set          (err_set),
    .err_cause        (err_cause),
    .err_clear        (err_clear),
    .irq_fence_set    (irq_fence_set),
    .irq_abort_set    (irq_abort_set),
    .evt_run_active   (evt_run_active),
    .dfetch_req_valid (dfetch_req_valid),
    .dfetch_req_ready (dfetch_req_ready),
    .dfetch_req_addr  (dfetch_req_addr),
    .dfetch_req_beats (dfetch_req_beats),
    .list_req_valid   (list_req_valid),
    .list_req_ready   (list_req_ready),
    .list_req_addr    (list_req_addr),
    .list_req_beats   (list_req_beats),
    .list_req_tag     (list_req_tag),
    .aload_req_valid  (aload_req_valid),
    .aload_req_ready  (aload_req_ready),
    .aload_req_addr   (aload_req_addr),
    .aload_req_count  (aload_req_count),
    .tload_req_valid  (tload_req_valid),
    .tload_req_ready  (tload_req_ready),
    .tload_req_addr   (tload_req_addr),
    .tload_req_slot   (tload_req_slot),
    .yload_req_valid  (yload_req_valid),
    .yload_req_ready  (yload_req_ready),
    .yload_req_addr   (yload_req_addr),
    .yload_req_ntypes (yload_req_ntypes),
    .store_req_valid  (store_req_valid),
    .store_req_ready  (store_req_ready),
    .store_req_addr   (store_req_addr),
    .store_req_beats  (store_req_beats),
    .drain            (drain),
    .dma_idle         (dma_idle),
    .dma_wr_idle      (dma_wr_idle),
    .run_valid        (run_valid),
    .run_ready        (run_ready),
    .run_tag          (run_tag),
    .run_nlists       (run_nlists),
    .run_npairs       (run_npairs),
    .stream_idle      (stream_idle),
    .sched_idle       (sched_idle),
    .tag_busy         (tag_busy),
    .sweep_start      (sweep_start),
    .store_start      (store_start),
    .store_first      (store_first),
    .store_count      (store_count),
    .store_clear      (store_clear),
    .store_trailer    (store_trailer),
    .atom_count       (atom_count),
    .imp_start        (imp_start),
    .imp_count        (imp_count),
    .imp_rec_addr     (imp_rec_addr),
    .imp_idx_addr     (imp_idx_addr),
    .imp_done         (imp_done),
    .imp_err_valid    (imp_err_valid),
    .imp_idle         (imp_idle),
    .import_active    (import_active),
    .scatter_idle     (scatter_idle),
    .reduce_collect   (reduce_collect),
    .reduce_clear     (reduce_clear),
    .reduce_busy      (reduce_busy),
    .run_set0         (run_set0),
    .run_set1         (run_set1),
    .inflight         (inflight),
    .list_offset      (list_offset),
    .queue_count      (queue_count),
    .load_active      (load_active),
    .err_pending      (err_pending),
    .mark_valid       (mark_now),
    .new_wins         (new_wins),
    .new_cause        (new_cause),
    .new_rank         (new_rank),
    .new_at_once      (new_at_once),
    .new_hold         (new_hold),
    .dma_err_valid    (dma_err_valid),
    .dma_err_write    (dma_err_write),
    .dma_err_client   (dma_err_client),
    .dma_err_tag      (dma_err_tag),
    .err_live         (err_live),
    .list_seq         (list_seq),
    .issued           (issued),
    .run_seq0         (run_seq0),
    .run_seq1         (run_seq1),
    .mark_offset      (mark_offset),
    .run_start        (run_start),
    .loaded           (loaded),
    .list_nlists      (list_nlists),
    .list_npairs      (list_npairs),
    .lb_start         (lb_start),
    .lb_list_addr     (lb_list_addr),
    .lb_cell_addr     (lb_cell_addr),
    .lb_excl_addr     (lb_excl_addr),
    .lb_excl          (lb_excl),
    .lb_drain         (lb_drain),
    .lb_done          (lb_done),
    .lb_err_valid     (lb_err_valid),
    .lb_idle          (lb_idle),
    .groups_start     (groups_start),
    .groups_clear     (groups_clear),
    .groups_abort     (groups_abort),
    .groups_busy      (groups_busy),
    .groups_job       (u_jobs.groups_job_reg)
);

bind vmd_desc_engine_fetch vmd_desc_engine_fetch_chk u_vmd_desc_engine_fetch_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .drain           (drain),
    .dfetch_req_valid(dfetch_req_valid),
    .dfetch_req_ready(dfetch_req_ready),
    .dfetch_req_addr (dfetch_req_addr),
    .dfetch_req_beats(dfetch_req_beats),
    .desc_valid      (desc_valid),
    .desc_ready      (desc_ready),
    .pop             (pop),
    .mark_valid      (mark_valid),
    .queue_count     (queue_count),
    .alloc           (alloc_reg),
    .push0           (push0),
    .push1           (push1),
    .job_left        (job_left_reg),
    .fstate          (fstate_reg)
);

// List streamer
bind vmd_list_streamer vmd_list_streamer_chk #(
    .NUM_PIPES  (NUM_PIPES),
    .PIPE_IDX_W (PIPE_IDX_W),
    .JFIFO_CNT_W(JFIFO_CNT_W),
    .JFIFO_DEPTH(JFIFO_DEPTH),
    .WINDOW     (WINDOW),
    .POP_W      (POP_W),
    .WR_CNT_W   (WR_CNT_W),
    .WR_MAX     (JFIFO_WR_MAX),
    .BEAT_W     (BEAT_W),
    .CAUSE_W    (CAUSE_W)
) u_vmd_list_streamer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .list_valid     (list_valid),
    .list_ready     (list_ready),
    .list_data      (list_data),
    .run_valid      (run_valid),
    .run_ready      (run_ready),
    .run_tag        (run_tag),
    .run_nlists     (run_nlists),
    .run_npairs     (run_npairs),
    .run_accept     (run_accept),
    .drain          (drain),
    .stream_idle    (stream_idle),
    .list_err_valid (list_err_valid),
    .list_err_cause (list_err_cause),
    .fifo_count     (fifo_count),
    .fifo_pop       (fifo_pop),
    .tag_written    (tag_written),
    .tag_stream_done(tag_stream_done),
    .runs_held      (runs_held_reg),
    .run_q_in_ready (run_q_in_ready),
    .load_q_push    (count_valid_reg),
    .load_q_in_ready(load_q_in_ready),
    .held           (held_reg),
    .retire         (retire),
    .stopped        (stopped),
    .seg_write      (seg_write),
    .seg_run_end    (seg_run_end),
    .seg_count      (seg_count),
    .fifo_write     (fifo_write)
);

bind vmd_list_streamer_parse vmd_list_streamer_parse_chk #(
    .PIPE_IDX_W(PIPE_IDX_W),
    .WR_CNT_W  (WR_CNT_W),
    .WR_MAX    (JFIFO_WR_MAX),
    .CAUSE_W   (CAUSE_W)
) u_vmd_list_streamer_parse_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .drain         (drain),
    .run_valid     (run_valid),
    .run_nlists    (run_nlists),
    .run_npairs    (run_npairs),
    .run_pop       (run_pop),
    .run_done      (run_done),
    .held          (held),
    .retire        (retire),
    .write_valid   (write_valid),
    .write_count   (write_count),
    .deal_valid    (deal_valid),
    .best_room     (best_room),
    .best_pipe     (best_pipe),
    .write_pipe    (write_pipe),
    .at_header     (at_header),
    .fire          (fire),
    .end_fire      (end_fire),
    .err_now       (err_now),
    .pairs_left    (pairs_left_reg),
    .seg_valid     (seg_valid),
    .seg_bad       (seg_bad),
    .seg_write     (seg_write),
    .seg_first_i   (seg_first_i),
    .seg_run_end   (seg_run_end),
    .seg_count     (seg_count),
    .active        (active),
    .stopped       (stopped),
    .list_err_valid(list_err_valid),
    .list_err_cause(list_err_cause)
);

bind vmd_list_streamer_deal vmd_list_streamer_deal_chk #(
    .NUM_PIPES  (NUM_PIPES),
    .PIPE_IDX_W (PIPE_IDX_W),
    .JFIFO_CNT_W(JFIFO_CNT_W),
    .JFIFO_DEPTH(JFIFO_DEPTH),
    .WR_MAX     (JFIFO_WR_MAX),
    .POP_W      (POP_W),
    .WR_CNT_W   (WR_CNT_W)
) u_vmd_list_streamer_deal_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain      (drain),
    .fifo_pop   (fifo_pop),
    .write_valid(write_valid),
    .write_pipe (write_pipe),
    .write_count(write_count),
    .deal_valid (deal_valid),
    .room       (room),
    .best_pipe  (best_pipe),
    .best_room  (best_room),
    .claim_reg  (claim_reg)
);

bind vmd_jfifo vmd_jfifo_chk #(
    .ENT_W      (ENT_W),
    .COLS       (COLS),
    .DEPTH      (JFIFO_DEPTH),
    .WINDOW     (WINDOW),
    .COL_W      (COL_W),
    .PTR_W      (PTR_W),
    .WR_CNT_W   (WR_CNT_W),
    .POP_W      (POP_W),
    .JFIFO_CNT_W(JFIFO_CNT_W)
) u_vmd_jfifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .wr_offer(wr_offer),
    .wr_valid(wr_valid),
    .wr_count(wr_count),
    .wr_data (wr_data),
    .tail_col(tail_col),
    .pop     (pop),
    .count   (count),
    .head    (head),
    .head_reg(head_reg),
    .tail_reg(tail_reg)
);

bind vmd_desc_engine_runset vmd_desc_engine_runset_chk u_vmd_desc_engine_runset_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_valid(load_valid),
    .load_tag  (load_tag),
    .run_set0  (run_set0),
    .run_set1  (run_set1),
    .top       (snap3_top_reg),
    .floor     (snap3_floor_reg)
);

bind vmd_accum_bank vmd_accum_bank_formal_chk u_vmd_accum_bank_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .upd_valid     (upd_valid),
    .upd_row       (upd_row),
    .upd_data      (upd_data),
    .store_rd_en   (store_rd_en),
    .store_rd_row  (store_rd_row),
    .store_rd_clear(store_rd_clear),
    .store_rd_data (store_rd_data),
    .sweep_en      (sweep_en),
    .sweep_row     (sweep_row),
    .e_valid_reg   (e_valid_reg),
    .ram_wr_addr   (ram_wr_addr),
    .ram_wr_data   (ram_wr_data)
);

// Halo import
bind vmd_halo_import vmd_halo_import_chk u_vmd_halo_import_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .drain         (drain),
    .start         (start),
    .count         (count),
    .atom_count    (atom_count),
    .idx_req_valid (idx_req_valid),
    .idx_req_ready (idx_req_ready),
    .idx_req_addr  (idx_req_addr),
    .idx_req_beats (idx_req_beats),
    .idx_valid     (idx_valid),
    .idx_ready     (idx_ready),
    .rec_req_valid (rec_req_valid),
    .rec_req_ready (rec_req_ready),
    .rec_req_addr  (rec_req_addr),
    .rec_req_beats (rec_req_beats),
    .rec_valid     (rec_valid),
    .rec_ready     (rec_ready),
    .add_valid     (add_valid),
    .add_ready     (add_ready),
    .add_con       (add_con),
    .done          (done),
    .err_valid     (err_valid),
    .err_cause     (err_cause),
    .idle          (idle),
    .idx_space     (idx_space_reg),
    .ibuf_landed   (ibuf_landed_reg),
    .ibuf_read     (ibuf_read),
    .ibeat_pop     (ibeat_pop),
    .stage_push    (ibuf_read_reg),
    .stage_in_ready(stage_in_ready),
    .word_valid    (word_valid_reg),
    .rec_head_valid(rec_head_valid)
);

// List builder filter. The lanes have no reset, so their checker counts from
// the reset of the filter around them.
bind vmd_list_builder_filter vmd_list_builder_filter_chk #(
    .NUM_BANKS(NUM_BANKS),
    .SETUP_LAT(SETUP_LAT)
) u_vmd_list_builder_filter_chk (
    .*
);
bind vmd_list_builder_lane vmd_list_builder_lane_chk u_vmd_list_builder_lane_chk (
    .*,
    .rst_n(vmd_list_builder_filter.rst_n)
);

// List builder packer
bind vmd_list_builder_pack vmd_list_builder_pack_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_list_builder_pack_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .start_list_addr(start_list_addr),
    .start_capacity (start_capacity),
    .drain          (drain),
    .row_valid      (row_valid),
    .row_ready      (row_ready),
    .in_valid       (in_valid),
    .in_pass        (in_pass),
    .in_tag         (in_tag),
    .credit_return  (credit_return),
    .bwr_req_valid  (bwr_req_valid),
    .bwr_req_ready  (bwr_req_ready),
    .bwr_req_addr   (bwr_req_addr),
    .bwr_req_beats  (bwr_req_beats),
    .bwr_data_valid (bwr_data_valid),
    .bwr_data_ready (bwr_data_ready),
    .bwr_data       (bwr_data),
    .bwr_strb       (bwr_strb),
    .wr_idle        (wr_idle),
    .done           (done),
    .err_valid      (err_valid),
    .err_cause      (err_cause),
    .nlists         (nlists),
    .npairs         (npairs),
    .pack_idle      (pack_idle),
    .in_push        (in_push),
    .in_q_ready     (in_q_ready),
    .in_q_count     (in_q_count),
    .in_q_valid     (in_q_valid),
    .need_row       (need_row),
    .row_q_valid    (row_q_valid),
    .fill_count     (fill_count_reg),
    .closed         (closed_reg),
    .fill_buf       (fill_buf_reg),
    .s4_lists       (s4_lists),
    .s4_has_entries (has_entries),
    .s4_spill       (spill)
);

// List builder, bound at the top level, which holds the run, load and
// import state that its atom store reads must not meet
bind vmd_top vmd_list_builder_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_list_builder_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .drain          (drain),
    .lb_start       (lb_start),
    .lb_list_addr   (lb_list_addr),
    .lb_capacity    (lb_capacity),
    .lb_drain       (lb_drain),
    .lb_done        (lb_done),
    .lb_err_valid   (lb_err_valid),
    .lb_nlists      (lb_nlists),
    .lb_npairs      (lb_npairs),
    .bwr_req_valid  (bwr_req_valid),
    .bwr_req_ready  (bwr_req_ready),
    .bwr_req_addr   (bwr_req_addr),
    .bwr_req_beats  (bwr_req_beats),
    .bwr_data_valid (bwr_data_valid),
    .bwr_data_ready (bwr_data_ready),
    .bwr_data       (bwr_data),
    .bwr_strb       (bwr_strb),
    .filt_valid     (u_list_builder.filt_valid),
    .filt_pass      (u_list_builder.filt_pass),
    .bld_rd_valid   (bld_rd_valid),
    .stream_idle    (stream_idle),
    .sched_idle     (sched_idle),
    .imp_idle       (imp_idle),
    .aload_req_valid(aload_req_valid),
    .aload_req_ready(aload_req_ready),
    .aload_done     (aload_done),
    .tload_req_valid(tload_req_valid),
    .tload_req_ready(tload_req_ready),
    .tload_done     (tload_done),
    .yload_req_valid(yload_req_valid),
    .yload_req_ready(yload_req_ready),
    .yload_done     (yload_done)
);

// List builder walker
bind vmd_list_builder_walk vmd_list_builder_walk_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_list_builder_walk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .drain         (drain),
    .start         (start),
    .brd_req_valid (brd_req_valid),
    .brd_req_ready (brd_req_ready),
    .brd_req_addr  (brd_req_addr),
    .brd_req_beats (brd_req_beats),
    .brd_valid     (brd_valid),
    .brd_ready     (brd_ready),
    .brd_data      (brd_data),
    .brd_err       (brd_err),
    .row_valid     (row_valid),
    .row_ready     (row_ready),
    .row_data      (row_data),
    .row_err       (row_err),
    .bld_rd_valid  (bld_rd_valid),
    .ck_valid      (ck_valid),
    .ck_tag        (ck_tag),
    .walk_err_valid(walk_err_valid),
    .walk_err_cause(walk_err_cause),
    .walk_idle     (walk_idle),
    .pending_beats (pending_beats_reg),
    .table_ok      (table_ok),
    .sinking       (state_reg == ST_SINK)
);

bind vmd_list_builder_chunks vmd_list_builder_chunks_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_list_builder_chunks_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .drain        (drain),
    .begin_job    (begin_job),
    .bld_rd_valid (bld_rd_valid),
    .ck_valid     (ck_valid),
    .ck_lane_valid(ck_lane_valid),
    .ck_ipos_load (ck_ipos_load),
    .ck_ipos_bank (ck_ipos_bank),
    .ck_i_first   (ck_i_first),
    .ck_tag       (ck_tag),
    .credit_return(credit_return),
    .credit_count (credit_reg),
    .issue_stage  (iss_valid_reg),
    .row_take     (row_take),
    .row_credit   (row_credit_reg),
    .item_push    (item_push),
    .item_ready   (item_ready),
    .ride         (ride),
    .issue_ipos   (issue_ipos),
    .row_wait     (row_wait),
    .b_take       (b_take),
    .range_ready  (range_ready),
    .range_release(range_release)
);

bind vmd_spread vmd_spread_chk #(
    .NUM_BANKS(NUM_BANKS)
) u_vmd_spread_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job_first         (job_first),
    .job_count         (job_count),
    .job_grid          (job_grid),
    .abort             (abort),
    .done              (done),
    .idle              (idle),
    .gather_valid      (gather_valid),
    .rd_valid          (rd_valid),
    .rd_row            (rd_row),
    .m_axis_grid_tvalid(m_axis_grid_tvalid),
    .m_axis_grid_tready(m_axis_grid_tready),
    .m_axis_grid_tdata (m_axis_grid_tdata),
    .m_axis_grid_tuser (m_axis_grid_tuser),
    .m_axis_grid_tlast (m_axis_grid_tlast),
    .evt_stall         (evt_stall)
);

bind vmd_spread_calc vmd_spread_calc_chk u_vmd_spread_calc_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .advance  (advance),
    .flush    (flush),
    .in_valid (in_valid),
    .in_pos   (in_pos),
    .in_charge(in_charge),
    .in_plane (in_plane),
    .in_grid  (in_grid),
    .in_last  (in_last),
    .out_valid(out_valid),
    .out_data (out_data),
    .out_index(out_index),
    .out_last (out_last),
    .busy     (busy)
);

// Group read-out, bound at the top level, which holds the pipelines' issue
// and the store data port that the read-out shares with the scatter unit
bind vmd_top vmd_groups_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_vmd_groups_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_valid        (issue_valid),
    .groups_start       (groups_start),
    .groups_busy        (groups_busy),
    .group_rd_clear     (group_rd_clear),
    .group_clear        (group_clear),
    .gdata_valid        (gdata_valid),
    .scatter_sdata_valid(scatter_sdata_valid),
    .sdata_valid        (sdata_valid),
    .sdata_ready        (sdata_ready)
);
