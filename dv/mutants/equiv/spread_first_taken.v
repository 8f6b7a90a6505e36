// ============================================================================
// spread_first_taken.v : sequencer with the first atom read on valid
// ============================================================================

// The spread unit loads spr_job_first only on a taken job request, so the
// first atom is compared only while spr_job_valid is high.
module spread_first_taken (
    clk,
    rst_n,
    ring_base,
    ring_size,
    ring_tail,
    abort_req,
    grid_size,
    grid_ctrl,
    home_lo,
    home_hi,
    spread_grid,
    queue_count,
    head_kind,
    head_irq,
    head_count,
    head_npairs,
    head_cause,
    head_index,
    list_offset,
    list_req_valid,
    inflight,
    issued,
    run_done,
    start_tag,
    job_done,
    atoms_loaded,
    atom_count,
    not_loaded_run,
    stream_idle,
    sched_idle,
    scatter_idle,
    reduce_busy,
    groups_busy,
    dma_idle,
    dma_wr_idle,
    imp_idle,
    lb_idle,
    tag_busy,
    sweep_busy,
    spr_job_ready,
    spr_done,
    spr_idle,
    cursor_hold,
    new_wins,
    new_at_once,
    new_cause,
    new_rank,
    new_index,
    new_tag,
    ring_head,
    status_busy,
    status_abort_busy,
    status_stopped,
    status_sweep,
    err_set,
    err_cause,
    err_addr,
    err_clear,
    irq_fence_set,
    irq_abort_set,
    completed,
    runs_started,
    evt_gap_reset,
    drain,
    drain_end,
    sweep_start,
    run_valid,
    run_ready,
    run_tag,
    run_nlists,
    run_npairs,
    spr_job_valid,
    spr_job_first,
    spr_job_count,
    spr_job_grid,
    spr_abort,
    abort_take,
    pop,
    run_start,
    spread_take,
    start_now,
    nonrun_take,
    abort_end,
    running,
    head_starting,
    err_live,
    err_pending,
    err_rank,
    exec_index
);

  `include "vmd_defs.vh"

  localparam QCNT_W = 4;
  localparam KIND_W = 4;
  localparam RANK_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [ADDR_W-1:0] ring_base;
  input wire [RING_SIZE_W-1:0] ring_size;
  input wire [RING_IDX_W-1:0] ring_tail;
  input wire abort_req;
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  input wire [31:0] spread_grid;
  input wire [QCNT_W-1:0] queue_count;
  input wire [KIND_W-1:0] head_kind;
  input wire head_irq;
  input wire [DESC_COUNT_W-1:0] head_count;
  input wire [DESC_NPAIRS_W-1:0] head_npairs;
  input wire [CAUSE_W-1:0] head_cause;
  input wire [RING_IDX_W-1:0] head_index;
  input wire [QCNT_W-1:0] list_offset;
  input wire list_req_valid;
  input wire [1:0] inflight;
  input wire [1:0] issued;
  input wire [1:0] run_done;
  input wire start_tag;
  input wire job_done;
  input wire atoms_loaded;
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire not_loaded_run;
  input wire stream_idle;
  input wire sched_idle;
  input wire scatter_idle;
  input wire reduce_busy;
  input wire groups_busy;
  input wire dma_idle;
  input wire dma_wr_idle;
  input wire imp_idle;
  input wire lb_idle;
  input wire [1:0] tag_busy;
  input wire sweep_busy;
  input wire spr_job_ready;
  input wire spr_done;
  input wire spr_idle;
  input wire cursor_hold;
  input wire new_wins;
  input wire new_at_once;
  input wire [CAUSE_W-1:0] new_cause;
  input wire [RANK_W-1:0] new_rank;
  input wire [RING_IDX_W-1:0] new_index;
  input wire new_tag;
  output wire [RING_IDX_W-1:0] ring_head;
  output wire status_busy;
  output wire status_abort_busy;
  output wire status_stopped;
  output wire status_sweep;
  output wire err_set;
  output wire [CAUSE_W-1:0] err_cause;
  output wire [ADDR_W-1:0] err_addr;
  output wire err_clear;
  output wire irq_fence_set;
  output wire irq_abort_set;
  output wire [31:0] completed;
  output wire [31:0] runs_started;
  output wire evt_gap_reset;
  output wire drain;
  output wire drain_end;
  output wire sweep_start;
  output wire run_valid;
  input wire run_ready;
  output wire run_tag;
  output wire [DESC_COUNT_W-1:0] run_nlists;
  output wire [DESC_NPAIRS_W-1:0] run_npairs;
  output wire spr_job_valid;
  output wire [ATOM_W-1:0] spr_job_first;
  output wire [ATOM_CNT_W-1:0] spr_job_count;
  output wire [SPREAD_GRID_W-1:0] spr_job_grid;
  output wire spr_abort;
  output wire abort_take;
  output wire pop;
  output wire run_start;
  output wire spread_take;
  output wire start_now;
  output wire nonrun_take;
  output wire abort_end;
  output wire running;
  output wire head_starting;
  output wire err_live;
  output wire err_pending;
  output wire [RANK_W-1:0] err_rank;
  output wire [RING_IDX_W-1:0] exec_index;

  wire [ATOM_W-1:0] first;

  assign spr_job_first = first & {ATOM_W{spr_job_valid}};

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
      .head_count       (head_count),
      .head_npairs      (head_npairs),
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
      .not_loaded_run   (not_loaded_run),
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
      .spr_job_first    (first),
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

endmodule
