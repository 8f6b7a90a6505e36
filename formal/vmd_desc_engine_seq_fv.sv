// ============================================================================
// vmd_desc_engine_seq_fv.sv : proof harness for the run start handshake
// ============================================================================

module vmd_desc_engine_seq_fv (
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
    run_ready
);

  `include "vmd_defs.vh"

  localparam QCNT_W = 4;
  localparam KIND_W = 4;
  localparam RANK_W = 3;
  localparam AGE_W = 3;

  // Sequencer states, as in the engine
  localparam [3:0] ST_RUN_START = 4'd3;
  localparam [3:0] ST_DRAIN = 4'd6;

  input logic clk;
  input logic rst_n;
  input logic [ADDR_W-1:0] ring_base;
  input logic [RING_SIZE_W-1:0] ring_size;
  input logic [RING_IDX_W-1:0] ring_tail;
  input logic abort_req;
  input logic [31:0] grid_size;
  input logic [31:0] grid_ctrl;
  input logic [31:0] home_lo;
  input logic [31:0] home_hi;
  input logic [31:0] spread_grid;
  input logic [QCNT_W-1:0] queue_count;
  input logic [KIND_W-1:0] head_kind;
  input logic head_irq;
  input logic [DESC_COUNT_W-1:0] head_count;
  input logic [DESC_NPAIRS_W-1:0] head_npairs;
  input logic [CAUSE_W-1:0] head_cause;
  input logic [RING_IDX_W-1:0] head_index;
  input logic [QCNT_W-1:0] list_offset;
  input logic list_req_valid;
  input logic [1:0] inflight;
  input logic [1:0] issued;
  input logic [1:0] run_done;
  input logic start_tag;
  input logic job_done;
  input logic atoms_loaded;
  input logic [ATOM_CNT_W-1:0] atom_count;
  input logic not_loaded_run;
  input logic stream_idle;
  input logic sched_idle;
  input logic scatter_idle;
  input logic reduce_busy;
  input logic groups_busy;
  input logic dma_idle;
  input logic dma_wr_idle;
  input logic imp_idle;
  input logic lb_idle;
  input logic [1:0] tag_busy;
  input logic sweep_busy;
  input logic spr_job_ready;
  input logic spr_done;
  input logic spr_idle;
  input logic cursor_hold;
  input logic new_wins;
  input logic new_at_once;
  input logic [CAUSE_W-1:0] new_cause;
  input logic [RANK_W-1:0] new_rank;
  input logic [RING_IDX_W-1:0] new_index;
  input logic new_tag;
  input logic run_ready;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [   RING_IDX_W-1:0] ring_head;
  logic                     status_busy;
  logic                     status_abort_busy;
  logic                     status_stopped;
  logic                     status_sweep;
  logic                     err_set;
  logic [      CAUSE_W-1:0] err_cause;
  logic [       ADDR_W-1:0] err_addr;
  logic                     err_clear;
  logic                     irq_fence_set;
  logic                     irq_abort_set;
  logic [             31:0] completed;
  logic [             31:0] runs_started;
  logic                     evt_gap_reset;
  logic                     drain;
  logic                     drain_end;
  logic                     sweep_start;
  logic                     run_valid;
  logic                     run_tag;
  logic [ DESC_COUNT_W-1:0] run_nlists;
  logic [DESC_NPAIRS_W-1:0] run_npairs;
  logic                     spr_job_valid;
  logic [       ATOM_W-1:0] spr_job_first;
  logic [   ATOM_CNT_W-1:0] spr_job_count;
  logic [SPREAD_GRID_W-1:0] spr_job_grid;
  logic                     spr_abort;
  logic                     abort_take;
  logic                     pop;
  logic                     run_start;
  logic                     spread_take;
  logic                     start_now;
  logic                     nonrun_take;
  logic                     abort_end;
  logic                     running;
  logic                     head_starting;
  logic                     err_live;
  logic                     err_pending;
  logic [       RANK_W-1:0] err_rank;
  logic [   RING_IDX_W-1:0] exec_index;

  vmd_desc_engine_seq u_dut (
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
  // Environment
  // ==========================================================================
  // Every input is free, the error map's outputs too, so an error of any
  // rank and hold can arrive in any cycle. Only the first cycle is a reset.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // ==========================================================================
  // Run start handshake
  // ==========================================================================
  logic [      3:0] state;
  logic             drain_reg;
  logic [AGE_W-1:0] drain_age;
  logic             run_valid_reg;

  assign state         = u_dut.state_reg;
  assign drain_reg     = u_dut.drain_reg;
  assign drain_age     = u_dut.drain_age_reg;
  assign run_valid_reg = u_dut.run_valid_reg;

  // A run is handed over only in a handshake that the engine records, out
  // of reset
  always_comb begin
    if (!init_reg && rst_n) assert (!(run_valid && run_ready && !drain) || run_start);
  end

  // Induction hints: the drain output is high exactly in the drain state,
  // and a start request is up only while starting or in the first drain cycle
  always_comb begin
    if (!init_reg) assert (drain_reg == (state == ST_DRAIN));
  end

  always_comb begin
    if (!init_reg)
      assert (!run_valid_reg || state == ST_RUN_START || (state == ST_DRAIN && drain_age == 3'd0));
  end

endmodule
