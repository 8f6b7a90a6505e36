// ============================================================================
// vmd_desc_engine_chk.sv : assertions for the descriptor engine
// ============================================================================

module vmd_desc_engine_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         abort_req,
    input logic [ 15:0] ring_head,
    input logic         status_busy,
    input logic         status_abort_busy,
    input logic         status_stopped,
    input logic         status_sweep,
    input logic [  1:0] status_runs,
    input logic         err_set,
    input logic [  3:0] err_cause,
    input logic         err_clear,
    input logic         irq_fence_set,
    input logic         irq_abort_set,
    input logic         evt_run_active,
    input logic         dfetch_req_valid,
    input logic         dfetch_req_ready,
    input logic [ 63:0] dfetch_req_addr,
    input logic [ 23:0] dfetch_req_beats,
    input logic         list_req_valid,
    input logic         list_req_ready,
    input logic [ 63:0] list_req_addr,
    input logic [ 23:0] list_req_beats,
    input logic [  3:0] list_req_tag,
    input logic         aload_req_valid,
    input logic         aload_req_ready,
    input logic [ 63:0] aload_req_addr,
    input logic [ 14:0] aload_req_count,
    input logic         tload_req_valid,
    input logic         tload_req_ready,
    input logic [ 63:0] tload_req_addr,
    input logic [  2:0] tload_req_slot,
    input logic         yload_req_valid,
    input logic         yload_req_ready,
    input logic [ 63:0] yload_req_addr,
    input logic [  6:0] yload_req_ntypes,
    input logic         store_req_valid,
    input logic         store_req_ready,
    input logic [ 63:0] store_req_addr,
    input logic [ 23:0] store_req_beats,
    input logic         drain,
    input logic         dma_idle,
    input logic         dma_wr_idle,
    input logic         run_valid,
    input logic         run_ready,
    input logic         run_tag,
    input logic [ 31:0] run_nlists,
    input logic [ 31:0] run_npairs,
    input logic         stream_idle,
    input logic         sched_idle,
    input logic [  1:0] tag_busy,
    input logic         sweep_start,
    input logic         store_start,
    input logic [ 13:0] store_first,
    input logic [ 14:0] store_count,
    input logic         store_clear,
    input logic         store_trailer,
    input logic [ 14:0] atom_count,
    input logic         imp_start,
    input logic [ 16:0] imp_count,
    input logic [ 63:0] imp_rec_addr,
    input logic [ 63:0] imp_idx_addr,
    input logic         imp_done,
    input logic         imp_err_valid,
    input logic         imp_idle,
    input logic         import_active,
    input logic         scatter_idle,
    input logic         reduce_collect,
    input logic         reduce_clear,
    input logic         reduce_busy,
    input logic [295:0] run_set0,
    input logic [295:0] run_set1,
    input logic [  1:0] inflight,
    input logic [  3:0] list_offset,
    input logic [  3:0] queue_count,
    input logic         load_active,
    input logic         err_pending,
    input logic         mark_valid,
    input logic         new_wins,
    input logic [  3:0] new_cause,
    input logic [  2:0] new_rank,
    input logic         new_at_once,
    input logic         new_hold,
    input logic         dma_err_valid,
    input logic         dma_err_write,
    input logic [  2:0] dma_err_client,
    input logic [  3:0] dma_err_tag,
    input logic         err_live,
    input logic [  3:0] list_seq,
    input logic [  1:0] issued,
    input logic [  3:0] run_seq0,
    input logic [  3:0] run_seq1,
    input logic [  2:0] mark_offset,
    input logic         run_start,
    input logic [ 22:0] loaded,
    input logic [ 31:0] list_nlists,
    input logic [ 31:0] list_npairs,
    input logic         lb_start,
    input logic [ 63:0] lb_list_addr,
    input logic [ 63:0] lb_cell_addr,
    input logic [ 63:0] lb_excl_addr,
    input logic         lb_excl,
    input logic         lb_drain,
    input logic         lb_done,
    input logic         lb_err_valid,
    input logic         lb_idle,
    input logic         groups_start,
    input logic         groups_clear,
    input logic         groups_abort,
    input logic         groups_busy,
    input logic         groups_job
);

  localparam [2:0] CLIENT_LIST = 3'd1;

  // List sequence numbers: the queue entries behind the cursor hold the
  // list_offset numbers before list_seq, and a run that still reads its list
  // holds one of the numbers before those.
  logic [3:0] run_back0;
  logic [3:0] run_back1;
  logic [3:0] err_back;
  logic       run_live0;
  logic       run_live1;
  logic       list_read_err;

  assign run_back0     = list_seq - run_seq0;
  assign run_back1     = list_seq - run_seq1;
  assign err_back      = list_seq - dma_err_tag;
  assign run_live0     = inflight[0] && !issued[0];
  assign run_live1     = inflight[1] && !issued[1];
  assign list_read_err = dma_err_valid && !dma_err_write && dma_err_client == CLIENT_LIST;

  logic last_tag;
  logic tag_seen;

  // Tag of the last run handed over since reset or abort
  always_ff @(posedge clk) begin
    if (!rst_n || (abort_req && !status_abort_busy)) begin
      tag_seen <= 1'b0;
      last_tag <= 1'b0;
    end else if (run_valid && run_ready && !drain) begin
      tag_seen <= 1'b1;
      last_tag <= run_tag;
    end
  end

  // List build from its start to its report or the end of a drain
  logic build_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || lb_done || lb_err_valid || $fell(drain)) begin
      build_busy <= 1'b0;
    end else if (lb_start) begin
      build_busy <= 1'b1;
    end
  end

  // Totals clear owed by the last read-out, a STORE_FORCES with clear
  logic clear_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_owed <= 1'b0;
    end else if (store_start) begin
      clear_owed <= store_trailer && store_clear;
    end else if (reduce_clear || groups_start) begin
      clear_owed <= 1'b0;
    end
  end

  // Reset: no request or pulse from the cycle after rst_n is sampled low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=>
      !dfetch_req_valid && !list_req_valid && !aload_req_valid && !tload_req_valid &&
      !yload_req_valid && !store_req_valid && !run_valid && !drain && !sweep_start &&
      !store_start && !reduce_collect && !reduce_clear && !err_set && !err_clear &&
      !irq_fence_set && !irq_abort_set && !imp_start && !lb_start && !groups_start &&
      !groups_abort);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known control outputs
  a_known :
  assert property (!$isunknown(
      {
        dfetch_req_valid,
        list_req_valid,
        aload_req_valid,
        tload_req_valid,
        yload_req_valid,
        store_req_valid,
        run_valid,
        drain,
        sweep_start,
        store_start,
        store_trailer,
        imp_start,
        lb_start,
        lb_drain,
        import_active,
        reduce_collect,
        reduce_clear,
        groups_start,
        groups_clear,
        groups_abort,
        err_set,
        err_clear,
        irq_fence_set,
        irq_abort_set,
        status_busy,
        status_abort_busy,
        status_stopped,
        status_sweep,
        status_runs,
        evt_run_active,
        ring_head
      }
  ));

  // Requests are held with their payload until taken, or withdrawn in a drain
  a_fetch_hold :
  assert property (dfetch_req_valid && !dfetch_req_ready && !drain |=> dfetch_req_valid && $stable(
      {dfetch_req_addr, dfetch_req_beats}
  ));
  a_list_hold :
  assert property (list_req_valid && !list_req_ready && !drain |=> list_req_valid && $stable(
      {list_req_addr, list_req_beats, list_req_tag}
  ));
  a_aload_hold :
  assert property (aload_req_valid && !aload_req_ready && !drain |=> aload_req_valid && $stable(
      {aload_req_addr, aload_req_count}
  ));
  a_tload_hold :
  assert property (tload_req_valid && !tload_req_ready && !drain |=> tload_req_valid && $stable(
      {tload_req_addr, tload_req_slot}
  ));
  a_yload_hold :
  assert property (yload_req_valid && !yload_req_ready && !drain |=> yload_req_valid && $stable(
      {yload_req_addr, yload_req_ntypes}
  ));
  a_store_hold :
  assert property (store_req_valid && !store_req_ready && !drain |=> store_req_valid && $stable(
      {store_req_addr, store_req_beats}
  ));
  a_run_hold :
  assert property (run_valid && !run_ready && !drain |=> run_valid && $stable(
      {run_tag, run_nlists, run_npairs}
  ));

  // Nothing is requested in a drain past its first cycle
  a_drain_quiet :
  assert property (drain && $past(
      drain
  ) |-> !dfetch_req_valid && !list_req_valid && !aload_req_valid && !tload_req_valid &&
      !yload_req_valid && !store_req_valid && !run_valid);
  a_drain_no_import :
  assert property (drain |-> !imp_start);
  a_drain_end :
  assert property ($fell(
      drain
  ) |-> $past(
      dma_idle && stream_idle && sched_idle && scatter_idle && !reduce_busy && !groups_busy
  ));

  // Job shapes
  a_fetch_aligned :
  assert property (dfetch_req_valid |-> dfetch_req_addr[5:0] == 6'd0);
  a_list_aligned :
  assert property (list_req_valid |-> list_req_addr[5:0] == 6'd0 && list_req_beats != 0);
  a_aload_aligned :
  assert property (aload_req_valid |-> aload_req_addr[5:0] == 6'd0);
  a_tload_aligned :
  assert property (tload_req_valid |-> tload_req_addr[5:0] == 6'd0);
  a_yload_aligned :
  assert property (yload_req_valid |-> yload_req_addr[5:0] == 6'd0);
  a_atom_count :
  assert property (aload_req_valid |-> aload_req_count != 0);
  a_ntypes :
  assert property (yload_req_valid |-> yload_req_ntypes inside {[1 : 64]});
  a_store_beats :
  assert property (store_req_valid && !groups_job |->
      store_req_beats == ((store_count + 24'd1) >> 1) + 24'(store_trailer) &&
      store_req_addr[5:0] == 0);
  a_groups_beats :
  assert property (store_req_valid && groups_job |->
      store_req_beats == 24'd3 && store_req_addr[5:0] == 0);
  a_one_load :
  assert property ($onehot0({aload_req_valid, tload_req_valid, yload_req_valid, store_req_valid}));

  // Read-outs: a store covers every loaded atom, an export a range inside them
  a_store_range :
  assert property (store_start |-> store_trailer ?
      (store_first == 14'd0 && store_count == atom_count) :
      (store_count != 15'd0 && {1'b0, store_first} + store_count <= atom_count));
  a_collect_store :
  assert property (reduce_collect |=> store_trailer);

  // Import start: one pulse to an idle unit, whole fields
  a_imp_start :
  assert property (imp_start |-> imp_idle && import_active && !drain);
  a_imp_pulse :
  assert property (imp_start |=> !imp_start);
  a_imp_fields :
  assert property (imp_start |-> imp_count inside {[17'd1 : 17'd65536]} &&
      imp_rec_addr[5:0] == 6'd0 && imp_idx_addr[5:0] == 6'd0);
  a_imp_reports :
  assert property (imp_done || imp_err_valid |-> import_active);

  // Import exclusion: the import shares the accumulator ports and the read
  // slots with runs, so it runs alone and starts from global idle
  a_import_alone :
  assert property (import_active |-> inflight == 2'b00 && !run_valid && !list_req_valid);
  a_import_from_idle :
  assert property ($rose(
      import_active
  ) |-> $past(
      inflight == 2'b00 && stream_idle && sched_idle && scatter_idle && !reduce_busy &&
      dma_wr_idle && imp_idle && !run_valid && !list_req_valid
  ));
  a_import_no_job :
  assert property (import_active |-> !aload_req_valid && !tload_req_valid && !yload_req_valid &&
      !store_req_valid && !store_start && !reduce_collect);

  // Ordering: a load, store or fence starts only with no run in flight, and
  // no list job goes out while a load runs
  a_load_alone :
  assert property ($rose(
      aload_req_valid || tload_req_valid || yload_req_valid
  ) |-> inflight == 2'b00 && stream_idle && sched_idle && scatter_idle);
  a_collect_alone :
  assert property (reduce_collect |-> inflight == 2'b00 && stream_idle && sched_idle &&
      scatter_idle);
  a_fence_alone :
  assert property (irq_fence_set |-> inflight == 2'b00);
  a_list_not_in_load :
  assert property ($rose(list_req_valid) |-> !load_active);
  a_list_cursor :
  assert property (list_offset <= queue_count);

  // Runs: at most two, tags alternate, a tag is free when its run starts
  a_two_runs :
  assert property (status_runs <= 2'd2);
  // STATUS.BUSY covers a run in flight, also after the ring is empty
  a_busy_runs :
  assert property (status_runs != 2'd0 |-> status_busy);
  // A request that rises in the first drain cycle is withdrawn in the next
  // one and never handed over, while the drain holds both tags busy, so it
  // is not checked.
  a_tag_free :
  assert property ($rose(run_valid) && !drain |-> !tag_busy[run_tag] && !inflight[run_tag]);
  // A run is handed over only in a start that the engine records, so that
  // its tag is in flight from the next cycle
  a_run_recorded :
  assert property (run_valid && run_ready && !drain |-> run_start);
  a_tag_alternate :
  assert property (run_valid && run_ready && !drain && tag_seen |-> run_tag != last_tag);
  a_active_run :
  assert property (evt_run_active |-> inflight != 2'b00);
  a_run_set0_held :
  assert property (inflight[0] && $past(inflight[0]) |-> $stable(run_set0));
  a_run_set1_held :
  assert property (inflight[1] && $past(inflight[1]) |-> $stable(run_set1));

  // List build: one pulse to an idle builder from global idle, whole fields,
  // and nothing else runs or loads until its report
  a_lb_drain :
  assert property (lb_drain == drain);
  a_lb_pulse :
  assert property (lb_start |=> !lb_start);
  a_lb_from_idle :
  assert property (lb_start |-> lb_idle && inflight == 2'b00 && stream_idle && sched_idle &&
      scatter_idle && !reduce_busy && dma_wr_idle && imp_idle && !drain);
  a_lb_fields :
  assert property (lb_start |-> lb_list_addr[5:0] == 6'd0 && lb_cell_addr[5:0] == 6'd0 &&
      lb_excl_addr[5:0] == 6'd0 && (lb_excl || lb_excl_addr == 64'd0));
  a_lb_alone :
  assert property (build_busy |-> inflight == 2'b00 && !run_valid && !list_req_valid &&
      !aload_req_valid && !tload_req_valid && !yload_req_valid && !store_req_valid &&
      !store_start && !imp_start && !reduce_collect);
  a_lb_reports :
  assert property (lb_done || lb_err_valid |-> build_busy);
  a_lb_one_report :
  assert property (!(lb_done && lb_err_valid));

  // Built list: cleared when a build starts, set three cycles after a build
  // is done, counts changed only by a completed build. A reset also clears
  // them, so the first cycle after one is not checked.
  a_list_cleared :
  assert property (lb_start |-> !loaded[2]);
  a_list_fell :
  assert property ($fell(loaded[2]) && $past(rst_n) |-> lb_start || drain);
  a_list_rose :
  assert property ($rose(loaded[2]) |-> $past(lb_done, 3));
  a_list_counts :
  assert property ($changed({list_nlists, list_npairs}) && $past(rst_n) |-> $past(lb_done));

  // Group read-out: one pulse from global idle with its write job, no pair
  // in flight anywhere, and no run or other job until the read-out is done
  a_groups_pulse :
  assert property (groups_start |=> !groups_start);
  a_groups_from_idle :
  assert property (groups_start |-> groups_job && !groups_busy && inflight == 2'b00 &&
      stream_idle && sched_idle && scatter_idle && !reduce_busy && imp_idle && lb_idle &&
      !run_valid && !drain);
  a_groups_with_job :
  assert property (groups_start |-> store_req_valid && !store_start && !reduce_collect);
  a_groups_no_run :
  assert property (groups_busy |-> inflight == 2'b00 && !run_valid && !store_start &&
      !reduce_collect && !imp_start && !lb_start);
  a_groups_abort :
  assert property (groups_abort |-> err_clear && reduce_clear && !drain && !groups_busy);
  a_groups_abort_pulse :
  assert property (groups_abort |=> !groups_abort);

  // The energy and virial totals and the pipelines' partials are cleared
  // only by an abort or once for a STORE_FORCES with clear. A STORE_GROUPS
  // or an EXPORT_FORCES leaves them as they are.
  a_reduce_clear_cause :
  assert property (reduce_clear |-> groups_abort || clear_owed);

  // Pulses
  a_sweep_pulse :
  assert property (sweep_start |=> !sweep_start);
  a_sweep_status :
  assert property (sweep_start |-> status_sweep);
  a_collect_pulse :
  assert property (reduce_collect |=> !reduce_collect);
  a_store_pulse :
  assert property (store_start |=> !store_start);
  a_err_pulse :
  assert property (err_set |=> !err_set);
  a_err_cause :
  assert property (err_set |-> err_cause != 4'd0 && status_stopped);
  a_err_exclusive :
  assert property (!(err_set && err_clear));
  a_abort_done :
  assert property (irq_abort_set |-> err_clear && !status_abort_busy);
  a_err_stop :
  assert property (status_stopped |-> !dfetch_req_valid && !run_valid);

  // Abort clears the head at once and is not taken twice
  a_abort_head :
  assert property (abort_req && !status_abort_busy |=> ring_head == 16'd0 && status_abort_busy
      && drain);
  a_fetch_quiet :
  assert property ($rose(
      dfetch_req_valid
  ) |-> $past(
      !status_abort_busy && !status_stopped && !status_sweep && !err_pending
  ));

  // The head moves by one, wraps at the ring end, or jumps for an abort or an
  // error report
  a_head_step :
  assert property ($changed(
      ring_head
  ) |-> ring_head == 16'd0 || err_set || {1'b0, ring_head} == ({1'b0, $past(
      ring_head
  )} + 17'd1));

  // Error map: the error mapping is combinational, so it is checked here
  a_new_cause :
  assert property (new_wins |-> new_cause != 4'd0);
  a_new_rank :
  assert property (new_wins |-> new_rank <= 3'd2);
  a_oldest_at_once :
  assert property (new_wins && new_rank == 3'd0 && !new_hold |-> new_at_once);
  a_mark_queue :
  assert property (mark_valid |-> queue_count != 4'd0 && !drain);
  a_error_stops :
  assert property (new_wins && new_at_once && !drain |=> drain);

  // List read errors: every live job has its own number, and an error names
  // exactly one of them. An abort numbers again from 0 while the runs it
  // drains still hold their numbers.
  a_run_seq_behind0 :
  assert property (run_live0 && !status_abort_busy |-> run_back0 > list_offset);
  a_run_seq_behind1 :
  assert property (run_live1 && !status_abort_busy |-> run_back1 > list_offset);
  a_run_seq_distinct :
  assert property (run_live0 && run_live1 |-> run_seq0 != run_seq1);
  a_list_err_named :
  assert property (list_read_err && err_live |-> $onehot(
      {
        run_live0 && run_seq0 == dma_err_tag,
        run_live1 && run_seq1 == dma_err_tag,
        err_back != 4'd0 && err_back <= list_offset
      }
  ));
  a_mark_entry :
  assert property (mark_valid |-> list_read_err && {1'b0, mark_offset} == list_offset - err_back);

  // Coverage
  c_error_held :
  cover property (new_wins && new_hold);
  c_mark_behind_head :
  cover property (mark_valid && mark_offset != 3'd0);
  c_two_runs :
  cover property (inflight == 2'b11);
  c_run_tag1 :
  cover property (run_valid && run_ready && run_tag);
  c_abort_in_run :
  cover property (abort_req && inflight != 2'b00);
  c_error_drain :
  cover property ($rose(drain) && !status_abort_busy);
  c_list_ahead :
  cover property (list_offset >= 4'd2);
  c_store_clear :
  cover property (store_start && store_clear);
  c_export :
  cover property (store_start && !store_trailer);
  c_export_clear :
  cover property (store_start && !store_trailer && store_clear);
  c_import :
  cover property (imp_start);
  c_fence_irq :
  cover property (irq_fence_set);
  c_build_done :
  cover property (lb_done);
  c_build_error :
  cover property (lb_err_valid);
  c_build_abort :
  cover property (build_busy && abort_req);
  c_built_run :
  cover property (run_start && loaded[2]);
  c_groups :
  cover property (groups_start && !groups_clear);
  c_groups_clear :
  cover property (groups_start && groups_clear);
  c_groups_write_error :
  cover property (groups_job && groups_busy && dma_err_valid && dma_err_write);
  c_groups_abort :
  cover property (groups_busy && abort_req);

endmodule
