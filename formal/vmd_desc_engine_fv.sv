// ============================================================================
// vmd_desc_engine_fv.sv : proof harness for import exclusion and run starts
// ============================================================================

module vmd_desc_engine_fv (
    clk,
    rst_n,
    ring_base,
    ring_size,
    ring_tail,
    ring_tail_write,
    abort_req,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    cutoff2,
    floor2,
    class_map,
    grid_size,
    grid_ctrl,
    home_lo,
    home_hi,
    spread_grid,
    dfetch_req_ready,
    desc_valid,
    desc_data,
    list_req_ready,
    aload_req_ready,
    aload_done,
    tload_req_ready,
    tload_done,
    yload_req_ready,
    yload_done,
    store_req_ready,
    store_done,
    dma_idle,
    dma_wr_idle,
    dma_err_valid,
    dma_err_write,
    dma_err_client,
    dma_err_tag,
    run_ready,
    stream_idle,
    list_err_valid,
    list_err_cause,
    list_err_tag,
    sched_idle,
    tag_busy,
    tag_issue_done,
    imp_done,
    imp_err_valid,
    imp_err_cause,
    imp_idle,
    lb_done,
    lb_err_valid,
    lb_err_cause,
    lb_nlists,
    lb_npairs,
    lb_idle,
    sweep_busy,
    store_busy,
    scatter_idle,
    reduce_busy,
    groups_busy,
    spr_job_ready,
    spr_done,
    spr_idle
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  localparam DMA_CLIENT_W = 3;

  // Sequencer states, as in the engine
  localparam [3:0] ST_RUN_START = 4'd3;
  localparam [3:0] ST_JOB = 4'd4;
  localparam [3:0] ST_ERR_WAIT = 4'd5;
  localparam [3:0] ST_DRAIN = 4'd6;

  input logic clk;
  input logic rst_n;
  input logic [ADDR_W-1:0] ring_base;
  input logic [RING_SIZE_W-1:0] ring_size;
  input logic [RING_IDX_W-1:0] ring_tail;
  input logic ring_tail_write;
  input logic abort_req;
  input logic [POS_W-1:0] box_x;
  input logic [POS_W-1:0] box_y;
  input logic [POS_W-1:0] box_z;
  input logic [POS_W-1:0] box_bx;
  input logic [POS_W-1:0] box_cx;
  input logic [POS_W-1:0] box_cy;
  input logic [R2_W-1:0] cutoff2;
  input logic [R2_W-1:0] floor2;
  input logic [CMAP_W-1:0] class_map;
  input logic [31:0] grid_size;
  input logic [31:0] grid_ctrl;
  input logic [31:0] home_lo;
  input logic [31:0] home_hi;
  input logic [31:0] spread_grid;
  input logic dfetch_req_ready;
  input logic desc_valid;
  input logic [BEAT_W-1:0] desc_data;
  input logic list_req_ready;
  input logic aload_req_ready;
  input logic aload_done;
  input logic tload_req_ready;
  input logic tload_done;
  input logic yload_req_ready;
  input logic yload_done;
  input logic store_req_ready;
  input logic store_done;
  input logic dma_idle;
  input logic dma_wr_idle;
  input logic dma_err_valid;
  input logic dma_err_write;
  input logic [DMA_CLIENT_W-1:0] dma_err_client;
  input logic [LIST_TAG_W-1:0] dma_err_tag;
  input logic run_ready;
  input logic stream_idle;
  input logic list_err_valid;
  input logic [CAUSE_W-1:0] list_err_cause;
  input logic list_err_tag;
  input logic sched_idle;
  input logic [1:0] tag_busy;
  input logic [1:0] tag_issue_done;
  input logic imp_done;
  input logic imp_err_valid;
  input logic [CAUSE_W-1:0] imp_err_cause;
  input logic imp_idle;
  input logic lb_done;
  input logic lb_err_valid;
  input logic [CAUSE_W-1:0] lb_err_cause;
  input logic [DESC_COUNT_W-1:0] lb_nlists;
  input logic [DESC_NPAIRS_W-1:0] lb_npairs;
  input logic lb_idle;
  input logic sweep_busy;
  input logic store_busy;
  input logic scatter_idle;
  input logic reduce_busy;
  input logic groups_busy;
  input logic spr_job_ready;
  input logic spr_done;
  input logic spr_idle;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [    RING_IDX_W-1:0] ring_head;
  logic                      status_busy;
  logic                      status_abort_busy;
  logic                      status_stopped;
  logic                      status_sweep;
  logic [               1:0] status_runs;
  logic                      err_set;
  logic [       CAUSE_W-1:0] err_cause;
  logic [        ADDR_W-1:0] err_addr;
  logic                      err_clear;
  logic                      irq_fence_set;
  logic                      irq_abort_set;
  logic [              31:0] completed;
  logic [              31:0] runs_started;
  logic [              22:0] loaded;
  logic [    ATOM_CNT_W-1:0] atom_count;
  logic                      evt_run_active;
  logic                      evt_gap_reset;
  logic                      dfetch_req_valid;
  logic [        ADDR_W-1:0] dfetch_req_addr;
  logic [   JOB_BEATS_W-1:0] dfetch_req_beats;
  logic                      desc_ready;
  logic                      list_req_valid;
  logic [        ADDR_W-1:0] list_req_addr;
  logic [   JOB_BEATS_W-1:0] list_req_beats;
  logic [    LIST_TAG_W-1:0] list_req_tag;
  logic                      aload_req_valid;
  logic [        ADDR_W-1:0] aload_req_addr;
  logic [    ATOM_CNT_W-1:0] aload_req_count;
  logic                      tload_req_valid;
  logic [        ADDR_W-1:0] tload_req_addr;
  logic [        SLOT_W-1:0] tload_req_slot;
  logic                      yload_req_valid;
  logic [        ADDR_W-1:0] yload_req_addr;
  logic [      NTYPES_W-1:0] yload_req_ntypes;
  logic                      store_req_valid;
  logic [        ADDR_W-1:0] store_req_addr;
  logic [   JOB_BEATS_W-1:0] store_req_beats;
  logic                      drain;
  logic                      run_valid;
  logic                      run_tag;
  logic [  DESC_COUNT_W-1:0] run_nlists;
  logic [ DESC_NPAIRS_W-1:0] run_npairs;
  logic [     RUN_SET_W-1:0] run_set0;
  logic [     RUN_SET_W-1:0] run_set1;
  logic                      imp_start;
  logic [IMPORT_COUNT_W-1:0] imp_count;
  logic [        ADDR_W-1:0] imp_rec_addr;
  logic [        ADDR_W-1:0] imp_idx_addr;
  logic [        ATOM_W-1:0] store_first;
  logic                      store_trailer;
  logic [  DESC_COUNT_W-1:0] list_nlists;
  logic [ DESC_NPAIRS_W-1:0] list_npairs;
  logic                      lb_start;
  logic [        ADDR_W-1:0] lb_list_addr;
  logic [  DESC_COUNT_W-1:0] lb_capacity;
  logic [        ADDR_W-1:0] lb_cell_addr;
  logic [        ADDR_W-1:0] lb_excl_addr;
  logic                      lb_excl;
  logic                      lb_drain;
  logic                      sweep_start;
  logic                      store_start;
  logic [    ATOM_CNT_W-1:0] store_count;
  logic                      store_clear;
  logic                      reduce_collect;
  logic                      reduce_clear;
  logic                      groups_start;
  logic                      groups_clear;
  logic                      groups_abort;
  logic                      spr_job_valid;
  logic [        ATOM_W-1:0] spr_job_first;
  logic [    ATOM_CNT_W-1:0] spr_job_count;
  logic [ SPREAD_GRID_W-1:0] spr_job_grid;
  logic                      spr_abort;

  vmd_desc_engine #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_tail        (ring_tail),
      .ring_tail_write  (ring_tail_write),
      .abort_req        (abort_req),
      .ring_head        (ring_head),
      .box_x            (box_x),
      .box_y            (box_y),
      .box_z            (box_z),
      .box_bx           (box_bx),
      .box_cx           (box_cx),
      .box_cy           (box_cy),
      .cutoff2          (cutoff2),
      .floor2           (floor2),
      .class_map        (class_map),
      .grid_size        (grid_size),
      .grid_ctrl        (grid_ctrl),
      .home_lo          (home_lo),
      .home_hi          (home_hi),
      .spread_grid      (spread_grid),
      .status_busy      (status_busy),
      .status_abort_busy(status_abort_busy),
      .status_stopped   (status_stopped),
      .status_sweep     (status_sweep),
      .status_runs      (status_runs),
      .err_set          (err_set),
      .err_cause        (err_cause),
      .err_addr         (err_addr),
      .err_clear        (err_clear),
      .irq_fence_set    (irq_fence_set),
      .irq_abort_set    (irq_abort_set),
      .completed        (completed),
      .runs_started     (runs_started),
      .loaded           (loaded),
      .atom_count       (atom_count),
      .list_nlists      (list_nlists),
      .list_npairs      (list_npairs),
      .evt_run_active   (evt_run_active),
      .evt_gap_reset    (evt_gap_reset),
      .dfetch_req_valid (dfetch_req_valid),
      .dfetch_req_ready (dfetch_req_ready),
      .dfetch_req_addr  (dfetch_req_addr),
      .dfetch_req_beats (dfetch_req_beats),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc_data        (desc_data),
      .list_req_valid   (list_req_valid),
      .list_req_ready   (list_req_ready),
      .list_req_addr    (list_req_addr),
      .list_req_beats   (list_req_beats),
      .list_req_tag     (list_req_tag),
      .aload_req_valid  (aload_req_valid),
      .aload_req_ready  (aload_req_ready),
      .aload_req_addr   (aload_req_addr),
      .aload_req_count  (aload_req_count),
      .aload_done       (aload_done),
      .tload_req_valid  (tload_req_valid),
      .tload_req_ready  (tload_req_ready),
      .tload_req_addr   (tload_req_addr),
      .tload_req_slot   (tload_req_slot),
      .tload_done       (tload_done),
      .yload_req_valid  (yload_req_valid),
      .yload_req_ready  (yload_req_ready),
      .yload_req_addr   (yload_req_addr),
      .yload_req_ntypes (yload_req_ntypes),
      .yload_done       (yload_done),
      .store_req_valid  (store_req_valid),
      .store_req_ready  (store_req_ready),
      .store_req_addr   (store_req_addr),
      .store_req_beats  (store_req_beats),
      .store_done       (store_done),
      .drain            (drain),
      .dma_idle         (dma_idle),
      .dma_wr_idle      (dma_wr_idle),
      .dma_err_valid    (dma_err_valid),
      .dma_err_write    (dma_err_write),
      .dma_err_client   (dma_err_client),
      .dma_err_tag      (dma_err_tag),
      .run_valid        (run_valid),
      .run_ready        (run_ready),
      .run_tag          (run_tag),
      .run_nlists       (run_nlists),
      .run_npairs       (run_npairs),
      .stream_idle      (stream_idle),
      .list_err_valid   (list_err_valid),
      .list_err_cause   (list_err_cause),
      .list_err_tag     (list_err_tag),
      .sched_idle       (sched_idle),
      .tag_busy         (tag_busy),
      .tag_issue_done   (tag_issue_done),
      .run_set0         (run_set0),
      .run_set1         (run_set1),
      .imp_start        (imp_start),
      .imp_count        (imp_count),
      .imp_rec_addr     (imp_rec_addr),
      .imp_idx_addr     (imp_idx_addr),
      .imp_done         (imp_done),
      .imp_err_valid    (imp_err_valid),
      .imp_err_cause    (imp_err_cause),
      .imp_idle         (imp_idle),
      .store_first      (store_first),
      .store_trailer    (store_trailer),
      .lb_start         (lb_start),
      .lb_list_addr     (lb_list_addr),
      .lb_capacity      (lb_capacity),
      .lb_cell_addr     (lb_cell_addr),
      .lb_excl_addr     (lb_excl_addr),
      .lb_excl          (lb_excl),
      .lb_drain         (lb_drain),
      .lb_done          (lb_done),
      .lb_err_valid     (lb_err_valid),
      .lb_err_cause     (lb_err_cause),
      .lb_nlists        (lb_nlists),
      .lb_npairs        (lb_npairs),
      .lb_idle          (lb_idle),
      .spr_job_valid    (spr_job_valid),
      .spr_job_ready    (spr_job_ready),
      .spr_job_first    (spr_job_first),
      .spr_job_count    (spr_job_count),
      .spr_job_grid     (spr_job_grid),
      .spr_abort        (spr_abort),
      .spr_done         (spr_done),
      .spr_idle         (spr_idle),
      .sweep_start      (sweep_start),
      .sweep_busy       (sweep_busy),
      .store_start      (store_start),
      .store_count      (store_count),
      .store_clear      (store_clear),
      .store_busy       (store_busy),
      .scatter_idle     (scatter_idle),
      .reduce_collect   (reduce_collect),
      .reduce_clear     (reduce_clear),
      .reduce_busy      (reduce_busy),
      .groups_start     (groups_start),
      .groups_clear     (groups_clear),
      .groups_abort     (groups_abort),
      .groups_busy      (groups_busy)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every neighbour input is free. Only the first cycle is a reset, because
  // no control flop has an initial value.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // ==========================================================================
  // Import exclusion
  // ==========================================================================
  logic import_active;
  logic global_idle;
  logic was_active_reg;
  logic was_idle_reg;

  assign import_active = u_dut.import_active;
  assign global_idle = u_dut.inflight == 2'b00 && stream_idle && sched_idle && scatter_idle &&
      !reduce_busy && dma_wr_idle && imp_idle && !run_valid && !list_req_valid;

  always_ff @(posedge clk) begin
    was_active_reg <= import_active;
    was_idle_reg   <= global_idle;
  end

  // While the import runs, no run is in flight or asked for and no list read
  // is asked for
  always_comb begin
    if (!init_reg)
      assert (!import_active || (u_dut.inflight == 2'b00 && !run_valid && !list_req_valid));
  end

  // The import starts from global idle
  always_comb begin
    if (!init_reg) assert (!import_active || was_active_reg || was_idle_reg);
  end

  // A group read-out starts with no run in flight or asked for, so no pair
  // is added to the group sums while they are read
  always_comb begin
    if (!init_reg) assert (!groups_start || (u_dut.inflight == 2'b00 && !run_valid));
  end

  // ==========================================================================
  // Spread exclusion
  // ==========================================================================
  localparam [2:0] JS_LOAD_REQ = 3'd1;
  localparam [2:0] JS_LOAD_WAIT = 3'd2;
  localparam [2:0] JS_BUILD = 3'd7;
  localparam [3:0] KIND_ATOMS = 4'd1;

  logic atoms_job;
  logic build_job;

  assign atoms_job = (u_dut.u_jobs.jstate_reg == JS_LOAD_REQ ||
      u_dut.u_jobs.jstate_reg == JS_LOAD_WAIT) && u_dut.u_jobs.load_kind_reg == KIND_ATOMS;
  assign build_job = (u_dut.u_jobs.jstate_reg == JS_BUILD);

  // No spread is taken while a LOAD_ATOMS or a BUILD_LIST executes, so the
  // atoms cannot change under a spread
  always_comb begin
    if (!init_reg) assert (!(u_dut.spread_take && (atoms_job || build_job)));
  end

  // ==========================================================================
  // Induction hints
  // ==========================================================================
  logic [3:0] state;
  logic       drain_reg;
  logic [2:0] drain_age;
  logic       run_valid_reg;

  assign state         = u_dut.u_seq.state_reg;
  assign drain_reg     = u_dut.u_seq.drain_reg;
  assign drain_age     = u_dut.u_seq.drain_age_reg;
  assign run_valid_reg = u_dut.u_seq.run_valid_reg;

  // An import job lasts while the sequencer waits for it or stops
  always_comb begin
    if (!init_reg)
      assert (!import_active || state == ST_JOB || state == ST_ERR_WAIT || state == ST_DRAIN);
  end

  // The drain output is high exactly in the drain state
  always_comb begin
    if (!init_reg) assert (drain_reg == (state == ST_DRAIN));
  end

  // A run start request is held only while starting or in the first drain
  // cycle
  always_comb begin
    if (!init_reg)
      assert (!run_valid_reg || state == ST_RUN_START || (state == ST_DRAIN && drain_age == 3'd0));
  end

  // A run is handed over only in a handshake that the engine records, out of
  // reset
  always_comb begin
    if (!init_reg && rst_n) assert (!(run_valid && u_dut.run_ready && !drain) || u_dut.run_start);
  end

endmodule
