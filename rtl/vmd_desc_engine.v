// ============================================================================
// vmd_desc_engine.v : descriptor sequencing, runs, errors and abort
// ============================================================================

module vmd_desc_engine (
    clk,
    rst_n,
    ring_base,
    ring_size,
    ring_tail,
    ring_tail_write,
    abort_req,
    ring_head,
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
    status_busy,
    status_abort_busy,
    status_stopped,
    status_sweep,
    status_runs,
    err_set,
    err_cause,
    err_addr,
    err_clear,
    irq_fence_set,
    irq_abort_set,
    completed,
    runs_started,
    loaded,
    atom_count,
    list_nlists,
    list_npairs,
    evt_run_active,
    evt_gap_reset,
    dfetch_req_valid,
    dfetch_req_ready,
    dfetch_req_addr,
    dfetch_req_beats,
    desc_valid,
    desc_ready,
    desc_data,
    list_req_valid,
    list_req_ready,
    list_req_addr,
    list_req_beats,
    list_req_tag,
    aload_req_valid,
    aload_req_ready,
    aload_req_addr,
    aload_req_count,
    aload_done,
    tload_req_valid,
    tload_req_ready,
    tload_req_addr,
    tload_req_slot,
    tload_done,
    yload_req_valid,
    yload_req_ready,
    yload_req_addr,
    yload_req_ntypes,
    yload_done,
    store_req_valid,
    store_req_ready,
    store_req_addr,
    store_req_beats,
    store_done,
    drain,
    dma_idle,
    dma_wr_idle,
    dma_err_valid,
    dma_err_write,
    dma_err_client,
    dma_err_tag,
    run_valid,
    run_ready,
    run_tag,
    run_nlists,
    run_npairs,
    stream_idle,
    list_err_valid,
    list_err_cause,
    list_err_tag,
    sched_idle,
    tag_busy,
    tag_issue_done,
    run_set0,
    run_set1,
    imp_start,
    imp_count,
    imp_rec_addr,
    imp_idx_addr,
    imp_done,
    imp_err_valid,
    imp_err_cause,
    imp_idle,
    store_first,
    store_trailer,
    lb_start,
    lb_list_addr,
    lb_capacity,
    lb_cell_addr,
    lb_excl_addr,
    lb_excl,
    lb_drain,
    lb_done,
    lb_err_valid,
    lb_err_cause,
    lb_nlists,
    lb_npairs,
    lb_idle,
    spr_job_valid,
    spr_job_ready,
    spr_job_first,
    spr_job_count,
    spr_job_grid,
    spr_abort,
    spr_done,
    spr_idle,
    sweep_start,
    sweep_busy,
    store_start,
    store_count,
    store_clear,
    store_busy,
    scatter_idle,
    reduce_collect,
    reduce_clear,
    reduce_busy,
    groups_start,
    groups_clear,
    groups_abort,
    groups_busy
);

  // Pipelines and banks do not shape the engine. They are kept so that every
  // unit takes the same build parameters.
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;
  /* verilator lint_on UNUSEDPARAM */
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes and codes
  // ==========================================================================

  localparam QCNT_W = 4;
  localparam QPTR_W = 3;
  localparam KIND_W = 4;
  localparam RANK_W = 3;
  localparam DMA_CLIENT_W = 3;
  localparam LOADED_W = 23;

  localparam [KIND_W-1:0] KIND_RUN = OP_RUN_PAIRS[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_FENCE = OP_FENCE[KIND_W-1:0];

  localparam [DMA_CLIENT_W-1:0] CLIENT_DESC = 3'd0;

  input wire clk;
  input wire rst_n;

  input wire [ADDR_W-1:0] ring_base;
  input wire [RING_SIZE_W-1:0] ring_size;
  input wire [RING_IDX_W-1:0] ring_tail;
  // The tail is compared as a level, so its write pulse is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ring_tail_write;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire abort_req;
  output wire [RING_IDX_W-1:0] ring_head;
  input wire [POS_W-1:0] box_x;
  input wire [POS_W-1:0] box_y;
  input wire [POS_W-1:0] box_z;
  input wire [POS_W-1:0] box_bx;
  input wire [POS_W-1:0] box_cx;
  input wire [POS_W-1:0] box_cy;
  input wire [R2_W-1:0] cutoff2;
  input wire [R2_W-1:0] floor2;
  input wire [CMAP_W-1:0] class_map;
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  input wire [31:0] spread_grid;

  output wire status_busy;
  output wire status_abort_busy;
  output wire status_stopped;
  output wire status_sweep;
  output wire [1:0] status_runs;
  output wire err_set;
  output wire [CAUSE_W-1:0] err_cause;
  output wire [ADDR_W-1:0] err_addr;
  output wire err_clear;
  output wire irq_fence_set;
  output wire irq_abort_set;
  output wire [31:0] completed;
  output wire [31:0] runs_started;
  output wire [LOADED_W-1:0] loaded;
  output wire [ATOM_CNT_W-1:0] atom_count;
  output wire [DESC_COUNT_W-1:0] list_nlists;
  output wire [DESC_NPAIRS_W-1:0] list_npairs;
  output wire evt_run_active;
  output wire evt_gap_reset;

  output wire dfetch_req_valid;
  input wire dfetch_req_ready;
  output wire [ADDR_W-1:0] dfetch_req_addr;
  output wire [JOB_BEATS_W-1:0] dfetch_req_beats;
  input wire desc_valid;
  output wire desc_ready;
  input wire [BEAT_W-1:0] desc_data;
  output wire list_req_valid;
  input wire list_req_ready;
  output wire [ADDR_W-1:0] list_req_addr;
  output wire [JOB_BEATS_W-1:0] list_req_beats;
  output wire [LIST_TAG_W-1:0] list_req_tag;
  output wire aload_req_valid;
  input wire aload_req_ready;
  output wire [ADDR_W-1:0] aload_req_addr;
  output wire [ATOM_CNT_W-1:0] aload_req_count;
  input wire aload_done;
  output wire tload_req_valid;
  input wire tload_req_ready;
  output wire [ADDR_W-1:0] tload_req_addr;
  output wire [SLOT_W-1:0] tload_req_slot;
  input wire tload_done;
  output wire yload_req_valid;
  input wire yload_req_ready;
  output wire [ADDR_W-1:0] yload_req_addr;
  output wire [NTYPES_W-1:0] yload_req_ntypes;
  input wire yload_done;
  output wire store_req_valid;
  input wire store_req_ready;
  output wire [ADDR_W-1:0] store_req_addr;
  output wire [JOB_BEATS_W-1:0] store_req_beats;
  input wire store_done;
  output wire drain;
  input wire dma_idle;
  input wire dma_wr_idle;
  input wire dma_err_valid;
  input wire dma_err_write;
  input wire [DMA_CLIENT_W-1:0] dma_err_client;
  input wire [LIST_TAG_W-1:0] dma_err_tag;

  output wire run_valid;
  input wire run_ready;
  output wire run_tag;
  output wire [DESC_COUNT_W-1:0] run_nlists;
  output wire [DESC_NPAIRS_W-1:0] run_npairs;
  input wire stream_idle;
  input wire list_err_valid;
  input wire [CAUSE_W-1:0] list_err_cause;
  input wire list_err_tag;
  input wire sched_idle;
  input wire [1:0] tag_busy;
  input wire [1:0] tag_issue_done;
  output wire [RUN_SET_W-1:0] run_set0;
  output wire [RUN_SET_W-1:0] run_set1;

  output wire imp_start;
  output wire [IMPORT_COUNT_W-1:0] imp_count;
  output wire [ADDR_W-1:0] imp_rec_addr;
  output wire [ADDR_W-1:0] imp_idx_addr;
  input wire imp_done;
  input wire imp_err_valid;
  input wire [CAUSE_W-1:0] imp_err_cause;
  input wire imp_idle;
  output wire [ATOM_W-1:0] store_first;
  output wire store_trailer;

  output wire lb_start;
  output wire [ADDR_W-1:0] lb_list_addr;
  output wire [DESC_COUNT_W-1:0] lb_capacity;
  output wire [ADDR_W-1:0] lb_cell_addr;
  output wire [ADDR_W-1:0] lb_excl_addr;
  output wire lb_excl;
  output wire lb_drain;
  input wire lb_done;
  input wire lb_err_valid;
  input wire [CAUSE_W-1:0] lb_err_cause;
  input wire [DESC_COUNT_W-1:0] lb_nlists;
  input wire [DESC_NPAIRS_W-1:0] lb_npairs;
  input wire lb_idle;

  output wire spr_job_valid;
  input wire spr_job_ready;
  output wire [ATOM_W-1:0] spr_job_first;
  output wire [ATOM_CNT_W-1:0] spr_job_count;
  output wire [SPREAD_GRID_W-1:0] spr_job_grid;
  output wire spr_abort;
  input wire spr_done;
  input wire spr_idle;

  output wire sweep_start;
  input wire sweep_busy;
  output wire store_start;
  output wire [ATOM_CNT_W-1:0] store_count;
  output wire store_clear;
  input wire store_busy;
  input wire scatter_idle;
  output wire reduce_collect;
  output wire reduce_clear;
  input wire reduce_busy;
  output wire groups_start;
  output wire groups_clear;
  output wire groups_abort;
  input wire groups_busy;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Queue head
  wire [QCNT_W-1:0] queue_count;
  wire [KIND_W-1:0] head_kind;
  wire head_irq;
  wire head_clear;
  wire head_energy;
  wire head_virial;
  wire head_option;
  wire head_groups;
  wire [DESC_ARG_W-1:0] head_arg;
  wire [DESC_COUNT_W-1:0] head_count;
  wire [ADDR_W-1:0] head_addr;
  wire [DESC_NPAIRS_W-1:0] head_npairs;
  wire [CAUSE_W-1:0] head_cause;
  wire [RING_IDX_W-1:0] head_index;
  wire [ADDR_W-1:0] head_idx_addr;
  wire [ADDR_W-1:0] head_cell_addr;

  // List cursor and runs in flight
  wire [KIND_W-1:0] list_kind;
  wire [CAUSE_W-1:0] list_cause;
  wire list_option;
  wire [ADDR_W-1:0] list_addr;
  wire [JOB_BEATS_W-1:0] list_beats;
  wire [QCNT_W-1:0] list_offset;
  wire [LIST_TAG_W-1:0] list_seq;
  wire [1:0] inflight;
  wire [1:0] issued;
  wire [1:0] run_done;
  wire start_tag;
  wire older_tag;
  wire [RING_IDX_W-1:0] run_index0;
  wire [RING_IDX_W-1:0] run_index1;
  wire [LIST_TAG_W-1:0] run_seq0;
  wire [LIST_TAG_W-1:0] run_seq1;

  // Load and store jobs
  wire cursor_hold;
  wire import_active;
  wire load_active;
  wire job_done;
  wire atoms_loaded;
  wire not_loaded_run;
  wire [NTYPES_W-1:0] ntypes;
  wire list_built;
  wire build_write_err = dma_err_valid && dma_err_write;
  wire [ADDR_W-1:0] built_addr;
  wire [JOB_BEATS_W-1:0] built_beats;

  // Sequence
  wire drain_end;
  wire abort_take;
  wire pop;
  wire run_start;
  wire spread_take;
  wire start_now;
  wire nonrun_take;
  wire abort_end;
  wire running;
  wire head_starting;
  wire err_live;
  wire err_pending;
  wire [RANK_W-1:0] err_rank;
  wire [RING_IDX_W-1:0] exec_index;

  // Error map
  wire mark_now;
  wire [QPTR_W-1:0] mark_offset;
  wire new_wins;
  wire new_at_once;
  // Read by the bound checker only, since the sequencer holds every error
  // raised in a run start
  /* verilator lint_off UNUSEDSIGNAL */
  wire new_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAUSE_W-1:0] new_cause;
  wire [RANK_W-1:0] new_rank;
  wire [RING_IDX_W-1:0] new_index;
  wire new_tag;

  // ==========================================================================
  // Built list
  // ==========================================================================

  // A run of the built list reads the list of the last completed build with
  // its counts. With no list built it reads nothing and fails at the head.
  wire head_built = head_option && (head_kind == KIND_RUN);
  wire cursor_built = list_option && (list_kind == KIND_RUN);
  wire [DESC_COUNT_W-1:0] start_count = head_built ? list_nlists : head_count;
  wire [DESC_NPAIRS_W-1:0] start_npairs = head_built ? list_npairs : head_npairs;
  wire [ADDR_W-1:0] cursor_addr = cursor_built ? built_addr : list_addr;
  wire [JOB_BEATS_W-1:0] cursor_beats = !cursor_built ? list_beats :
      list_built ? built_beats : {JOB_BEATS_W{1'b0}};
  wire run_not_loaded = not_loaded_run || (head_built && !list_built);

  // ==========================================================================
  // Run register sets
  // ==========================================================================

  wire [SLOTS-1:0] needed_slots;

  vmd_desc_engine_runset u_runset (
      .clk         (clk),
      .rst_n       (rst_n),
      .box_x       (box_x),
      .box_y       (box_y),
      .box_z       (box_z),
      .box_bx      (box_bx),
      .box_cx      (box_cx),
      .box_cy      (box_cy),
      .cutoff2     (cutoff2),
      .floor2      (floor2),
      .class_map   (class_map),
      .run_ntypes  (ntypes),
      .run_energy  (head_energy),
      .run_virial  (head_virial),
      .run_groups  (head_groups),
      .load_valid  (start_now),
      .load_tag    (start_tag),
      .needed_slots(needed_slots),
      .run_set0    (run_set0),
      .run_set1    (run_set1)
  );

  // ==========================================================================
  // Descriptor order, error stop and abort
  // ==========================================================================

  vmd_desc_engine_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_tail        (ring_tail),
      .abort_req        (abort_req),
      .grid_size        (grid_size),
      .grid_ctrl        (grid_ctrl),
      .home_lo          (home_lo),
      .home_hi          (home_hi),
      .spread_grid      (spread_grid),
      .queue_count      (queue_count),
      .head_kind        (head_kind),
      .head_irq         (head_irq),
      .head_count       (start_count),
      .head_npairs      (start_npairs),
      .head_cause       (head_cause),
      .head_index       (head_index),
      .list_offset      (list_offset),
      .list_req_valid   (list_req_valid),
      .inflight         (inflight),
      .issued           (issued),
      .run_done         (run_done),
      .start_tag        (start_tag),
      .job_done         (job_done),
      .atoms_loaded     (atoms_loaded),
      .atom_count       (atom_count),
      .not_loaded_run   (run_not_loaded),
      .stream_idle      (stream_idle),
      .sched_idle       (sched_idle),
      .scatter_idle     (scatter_idle),
      .reduce_busy      (reduce_busy),
      .groups_busy      (groups_busy),
      .dma_idle         (dma_idle),
      .dma_wr_idle      (dma_wr_idle),
      .imp_idle         (imp_idle),
      .lb_idle          (lb_idle),
      .tag_busy         (tag_busy),
      .sweep_busy       (sweep_busy),
      .spr_job_ready    (spr_job_ready),
      .spr_done         (spr_done),
      .spr_idle         (spr_idle),
      .cursor_hold      (cursor_hold),
      .new_wins         (new_wins),
      .new_at_once      (new_at_once),
      .new_cause        (new_cause),
      .new_rank         (new_rank),
      .new_index        (new_index),
      .new_tag          (new_tag),
      .ring_head        (ring_head),
      .status_busy      (status_busy),
      .status_abort_busy(status_abort_busy),
      .status_stopped   (status_stopped),
      .status_sweep     (status_sweep),
      .err_set          (err_set),
      .err_cause        (err_cause),
      .err_addr         (err_addr),
      .err_clear        (err_clear),
      .irq_fence_set    (irq_fence_set),
      .irq_abort_set    (irq_abort_set),
      .completed        (completed),
      .runs_started     (runs_started),
      .evt_gap_reset    (evt_gap_reset),
      .drain            (drain),
      .drain_end        (drain_end),
      .sweep_start      (sweep_start),
      .run_valid        (run_valid),
      .run_ready        (run_ready),
      .run_tag          (run_tag),
      .run_nlists       (run_nlists),
      .run_npairs       (run_npairs),
      .spr_job_valid    (spr_job_valid),
      .spr_job_first    (spr_job_first),
      .spr_job_count    (spr_job_count),
      .spr_job_grid     (spr_job_grid),
      .spr_abort        (spr_abort),
      .abort_take       (abort_take),
      .pop              (pop),
      .run_start        (run_start),
      .spread_take      (spread_take),
      .start_now        (start_now),
      .nonrun_take      (nonrun_take),
      .abort_end        (abort_end),
      .running          (running),
      .head_starting    (head_starting),
      .err_live         (err_live),
      .err_pending      (err_pending),
      .err_rank         (err_rank),
      .exec_index       (exec_index)
  );

  // ==========================================================================
  // List jobs and runs in flight
  // ==========================================================================

  vmd_desc_engine_runs u_runs (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort_take),
      .drain         (drain),
      .drain_end     (drain_end),
      .cursor_enable (running && !err_pending && !cursor_hold),
      .queue_count   (queue_count),
      .list_kind     (list_kind),
      .list_cause    (list_cause),
      .list_addr     (cursor_addr),
      .list_beats    (cursor_beats),
      .list_req_valid(list_req_valid),
      .list_req_ready(list_req_ready),
      .list_req_addr (list_req_addr),
      .list_req_beats(list_req_beats),
      .list_req_tag  (list_req_tag),
      .run_start     (run_start),
      .run_tag       (run_tag),
      .run_pop       (pop && head_kind == KIND_RUN),
      .spread_pop    (spread_take),
      .head_index    (head_index),
      .tag_busy      (tag_busy),
      .tag_issue_done(tag_issue_done),
      .list_offset   (list_offset),
      .list_seq      (list_seq),
      .inflight      (inflight),
      .issued        (issued),
      .run_done      (run_done),
      .start_tag     (start_tag),
      .older_tag     (older_tag),
      .run_index0    (run_index0),
      .run_index1    (run_index1),
      .run_seq0      (run_seq0),
      .run_seq1      (run_seq1)
  );

  // ==========================================================================
  // Load and store jobs
  // ==========================================================================

  vmd_desc_engine_jobs u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .drain_end       (drain_end),
      .clear_all       (abort_end),
      .start           (nonrun_take && head_kind != KIND_FENCE),
      .head_kind       (head_kind),
      .head_clear      (head_clear),
      .head_arg        (head_arg),
      .head_count      (head_count),
      .head_addr       (head_addr),
      .head_first      (head_npairs[ATOM_W-1:0]),
      .head_idx_addr   (head_idx_addr),
      .head_cell_addr  (head_cell_addr),
      .head_excl       (head_option),
      .needed_slots    (needed_slots),
      .aload_req_valid (aload_req_valid),
      .aload_req_ready (aload_req_ready),
      .aload_req_addr  (aload_req_addr),
      .aload_req_count (aload_req_count),
      .aload_done      (aload_done),
      .tload_req_valid (tload_req_valid),
      .tload_req_ready (tload_req_ready),
      .tload_req_addr  (tload_req_addr),
      .tload_req_slot  (tload_req_slot),
      .tload_done      (tload_done),
      .yload_req_valid (yload_req_valid),
      .yload_req_ready (yload_req_ready),
      .yload_req_addr  (yload_req_addr),
      .yload_req_ntypes(yload_req_ntypes),
      .yload_done      (yload_done),
      .store_req_valid (store_req_valid),
      .store_req_ready (store_req_ready),
      .store_req_addr  (store_req_addr),
      .store_req_beats (store_req_beats),
      .store_done      (store_done),
      .store_start     (store_start),
      .store_first     (store_first),
      .store_count     (store_count),
      .store_clear     (store_clear),
      .store_trailer   (store_trailer),
      .store_busy      (store_busy),
      .reduce_collect  (reduce_collect),
      .reduce_clear    (reduce_clear),
      .reduce_busy     (reduce_busy),
      .imp_start       (imp_start),
      .imp_count       (imp_count),
      .imp_rec_addr    (imp_rec_addr),
      .imp_idx_addr    (imp_idx_addr),
      .imp_done        (imp_done),
      .lb_start        (lb_start),
      .lb_list_addr    (lb_list_addr),
      .lb_capacity     (lb_capacity),
      .lb_cell_addr    (lb_cell_addr),
      .lb_excl_addr    (lb_excl_addr),
      .lb_excl         (lb_excl),
      .lb_done         (lb_done),
      .write_err       (build_write_err),
      .lb_nlists       (lb_nlists),
      .lb_npairs       (lb_npairs),
      .scatter_idle    (scatter_idle),
      .cursor_hold     (cursor_hold),
      .import_active   (import_active),
      .load_active     (load_active),
      .job_done        (job_done),
      .atoms_loaded    (atoms_loaded),
      .run_not_loaded  (not_loaded_run),
      .ntypes          (ntypes),
      .loaded          (loaded),
      .atom_count      (atom_count),
      .list_built      (list_built),
      .built_addr      (built_addr),
      .built_nlists    (list_nlists),
      .built_npairs    (list_npairs),
      .built_beats     (built_beats),
      .groups_start    (groups_start),
      .groups_clear    (groups_clear),
      .groups_abort    (groups_abort),
      .groups_busy     (groups_busy)
  );

  // ==========================================================================
  // Error mapping
  // ==========================================================================

  vmd_desc_engine_errmap u_errmap (
      .dma_err_valid (dma_err_valid),
      .dma_err_write (dma_err_write),
      .dma_err_client(dma_err_client),
      .dma_err_tag   (dma_err_tag),
      .list_err_valid(list_err_valid),
      .list_err_cause(list_err_cause),
      .list_err_tag  (list_err_tag),
      .imp_err_valid (imp_err_valid),
      .imp_err_cause (imp_err_cause),
      .lb_err_valid  (lb_err_valid),
      .lb_err_cause  (lb_err_cause),
      .err_live      (err_live),
      .running       (running),
      .head_starting (head_starting),
      .inflight      (inflight),
      .issued        (issued),
      .older_tag     (older_tag),
      .start_tag     (start_tag),
      .list_offset   (list_offset),
      .list_seq      (list_seq),
      .run_index0    (run_index0),
      .run_index1    (run_index1),
      .run_seq0      (run_seq0),
      .run_seq1      (run_seq1),
      .exec_index    (exec_index),
      .head_index    (head_index),
      .err_pending   (err_pending),
      .err_rank      (err_rank),
      .mark_valid    (mark_now),
      .mark_offset   (mark_offset),
      .new_wins      (new_wins),
      .new_at_once   (new_at_once),
      .new_hold      (new_hold),
      .new_cause     (new_cause),
      .new_rank      (new_rank),
      .new_index     (new_index),
      .new_tag       (new_tag)
  );

  // ==========================================================================
  // Fetch, decode and queue
  // ==========================================================================

  wire fetch_enable = running && !err_pending && !status_abort_busy;
  wire fetch_err = dma_err_valid && !dma_err_write && dma_err_client == CLIENT_DESC;

  vmd_desc_engine_fetch #(
      .MAX_ATOMS(MAX_ATOMS)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_tail       (ring_tail),
      .enable          (fetch_enable),
      .flush           (abort_take),
      .drain           (drain),
      .dfetch_req_valid(dfetch_req_valid),
      .dfetch_req_ready(dfetch_req_ready),
      .dfetch_req_addr (dfetch_req_addr),
      .dfetch_req_beats(dfetch_req_beats),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_data       (desc_data),
      .fetch_err       (fetch_err),
      .pop             (pop),
      .mark_valid      (mark_now),
      .mark_offset     (mark_offset),
      .list_offset     (list_offset),
      .queue_count     (queue_count),
      .head_kind       (head_kind),
      .head_irq        (head_irq),
      .head_clear      (head_clear),
      .head_energy     (head_energy),
      .head_virial     (head_virial),
      .head_option     (head_option),
      .head_groups     (head_groups),
      .head_arg        (head_arg),
      .head_count      (head_count),
      .head_addr       (head_addr),
      .head_npairs     (head_npairs),
      .head_cause      (head_cause),
      .head_index      (head_index),
      .head_idx_addr   (head_idx_addr),
      .head_cell_addr  (head_cell_addr),
      .list_kind       (list_kind),
      .list_cause      (list_cause),
      .list_option     (list_option),
      .list_addr       (list_addr),
      .list_beats      (list_beats)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign status_runs = {1'b0, inflight[0]} + {1'b0, inflight[1]};
  assign evt_run_active = |(inflight & ~issued);
  assign lb_drain = drain;

endmodule
