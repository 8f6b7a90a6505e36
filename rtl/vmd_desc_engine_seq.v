// ============================================================================
// vmd_desc_engine_seq.v : descriptor order, error stop and abort
// ============================================================================

module vmd_desc_engine_seq (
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

  // ==========================================================================
  // Local sizes, codes and states
  // ==========================================================================

  localparam QCNT_W = 4;
  localparam KIND_W = 4;
  localparam RANK_W = 3;
  localparam GUARD_W = 2;
  localparam AGE_W = 3;

  localparam [KIND_W-1:0] KIND_ATOMS = OP_LOAD_ATOMS[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_RUN = OP_RUN_PAIRS[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_STORE = OP_STORE_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_FENCE = OP_FENCE[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_EXPORT = OP_EXPORT_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_IMPORT = OP_IMPORT_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_BUILD = OP_BUILD_LIST[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_SPREAD = OP_SPREAD_CHARGES[KIND_W-1:0];

  // Grid check
  localparam XY_W = 2 * GRID_DIM_W;
  localparam CELLS_W = 3 * GRID_DIM_W;
  localparam [GRID_DIM_W-1:0] DIM_MAX = GRID_DIM_MAX;
  localparam [CELLS_W-1:0] CELLS_LIMIT = CELLS_MAX;

  // Error ranks, as in the error map
  localparam [RANK_W-1:0] RANK_OLDER = 3'd0;
  localparam [RANK_W-1:0] RANK_YOUNGER = 3'd1;
  localparam [RANK_W-1:0] RANK_HEAD = 3'd2;

  // The drain ends no earlier than this many cycles after it rises, so that
  // the idle inputs have seen the requests withdrawn in its first cycle.
  localparam [AGE_W-1:0] DRAIN_MIN = 3'd4;

  localparam ST_SWEEP_START = 4'd0;
  localparam ST_SWEEP_WAIT = 4'd1;
  localparam ST_IDLE = 4'd2;
  localparam ST_RUN_START = 4'd3;
  localparam ST_JOB = 4'd4;
  localparam ST_ERR_WAIT = 4'd5;
  localparam ST_DRAIN = 4'd6;
  localparam ST_ERR_ADDR = 4'd7;
  localparam ST_ERR_REPORT = 4'd8;
  localparam ST_STOPPED = 4'd9;
  localparam ST_ABORT_END = 4'd10;
  localparam ST_EXPORT_RANGE = 4'd11;
  localparam ST_EXPORT_TAKE = 4'd12;
  localparam ST_BUILD_RANGE = 4'd13;
  localparam ST_BUILD_CELLS = 4'd14;
  localparam ST_BUILD_TAKE = 4'd15;

  // Spread take, beside the sequencer
  localparam SP_IDLE = 2'd0;
  localparam SP_RANGE = 2'd1;
  localparam SP_TAKE = 2'd2;

  localparam [SPREAD_K_W-1:0] K_MIN = SPREAD_K_MIN;
  localparam [SPREAD_K_W-1:0] K_MAX = SPREAD_K_MAX;

  input wire clk;
  input wire rst_n;
  input wire [ADDR_W-1:0] ring_base;
  input wire [RING_SIZE_W-1:0] ring_size;
  input wire [RING_IDX_W-1:0] ring_tail;
  input wire abort_req;
  // Reserved register bits read zero and are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  input wire [31:0] spread_grid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue head, runs and jobs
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

  // Neighbours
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

  // Error map
  input wire new_wins;
  input wire new_at_once;
  input wire [CAUSE_W-1:0] new_cause;
  input wire [RANK_W-1:0] new_rank;
  input wire [RING_IDX_W-1:0] new_index;
  input wire new_tag;

  // Status and reports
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

  // Sequence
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

  // ==========================================================================
  // Declarations
  // ==========================================================================

  reg [3:0] state_reg;
  reg [RING_IDX_W-1:0] head_reg;
  reg abort_busy_reg;
  reg stopped_reg;
  reg busy_reg;
  reg prev_run_reg;
  reg [GUARD_W-1:0] guard_reg;
  reg [AGE_W-1:0] drain_age_reg;
  reg drain_reg;
  reg [RING_IDX_W-1:0] exec_index_reg;

  // Export range check, one compare per stage
  reg first_over_reg;
  reg [ATOM_CNT_W-1:0] room_reg;
  reg range_err_reg;

  // Grid check of a list build, one product per stage
  reg grid_bad_reg;
  reg [XY_W-1:0] cells_xy_reg;
  reg [GRID_DIM_W-1:0] cells_nz_reg;
  reg [CELLS_W-1:0] cells_reg;

  // Spread take: range check in two stages, then the hand-over
  reg [1:0] spread_state_reg;
  reg spread_first_over_reg;
  reg [ATOM_CNT_W-1:0] spread_room_reg;
  reg [DESC_COUNT_W-1:0] spread_count_reg;
  reg [ATOM_W-1:0] spread_first_reg;
  reg [SPREAD_GRID_W-1:0] spread_grid_reg;
  reg spread_range_err_reg;
  reg spread_valid_reg;
  reg solo_job_reg;

  // Error capture
  reg err_pending_reg;
  reg [RANK_W-1:0] err_rank_reg;
  reg [CAUSE_W-1:0] err_cause_reg;
  reg [RING_IDX_W-1:0] err_index_reg;
  reg err_tag_reg;
  reg [31:0] err_addr_lo_reg;
  reg err_addr_carry_reg;
  reg [ADDR_W-1:0] err_addr_reg;

  // Counts. The count for the next FENCE starts at 1 for the FENCE itself,
  // so that COMPLETED takes a single add.
  reg [31:0] completed_reg;
  reg [31:0] fence_count_reg;
  reg fence_fire_reg;
  reg fence_irq_reg;
  reg [31:0] runs_started_reg;

  // Requests and pulses
  reg run_valid_reg;
  reg run_tag_reg;
  reg [DESC_COUNT_W-1:0] run_nlists_reg;
  reg [DESC_NPAIRS_W-1:0] run_npairs_reg;
  reg sweep_start_reg;
  reg err_set_reg;
  reg err_clear_reg;
  reg irq_fence_reg;
  reg irq_abort_reg;
  reg gap_reset_reg;

  // ==========================================================================
  // Dispatch conditions
  // ==========================================================================

  wire head_valid = (queue_count != {QCNT_W{1'b0}});
  wire head_is_run = (head_kind == KIND_RUN);
  wire head_is_export = (head_kind == KIND_EXPORT);
  wire head_is_build = (head_kind == KIND_BUILD);
  wire head_is_spread = (head_kind == KIND_SPREAD);
  wire head_needs_atoms = (head_kind == KIND_STORE) || (head_kind == KIND_IMPORT);

  // An import also waits for the list cursor to stop on it with no list read
  // asked for. This holds whenever the head is not a run, and stating it here
  // keeps list reads out of the import by construction.
  wire cursor_parked = !list_req_valid && (list_offset == {QCNT_W{1'b0}});
  wire import_wait = (head_kind == KIND_IMPORT) && !cursor_parked;

  // Everything earlier has finished its effect and every write is answered
  wire global_idle = !(|inflight) && stream_idle && sched_idle && scatter_idle &&
      !reduce_busy && !groups_busy && dma_wr_idle && imp_idle && lb_idle;
  // The unit holds a job from the cycle after its hand-over, and its idle
  // follows at once. A done pulse is counted before a FENCE may read the
  // count.
  wire spread_quiet = spr_idle && !spr_done && !spread_valid_reg;
  wire spread_wait = ((head_kind == KIND_ATOMS) || head_is_build || (head_kind == KIND_FENCE)) &&
      !spread_quiet;

  // A spread taken before the stop is sent in full, so every drain waits
  // for it. A group read-out always reads every sum, and the DMA drops its
  // beats while draining.
  wire drain_done = dma_idle && stream_idle && sched_idle && scatter_idle && !reduce_busy &&
      !groups_busy && imp_idle && lb_idle && spread_quiet && (drain_age_reg >= DRAIN_MIN);
  wire run_may_start = head_is_run && (list_offset != {QCNT_W{1'b0}}) &&
      (prev_run_reg || global_idle) && !inflight[start_tag] && !tag_busy[start_tag];
  wire start_fire = run_valid_reg && run_ready && !drain_reg;

  assign drain_end = (state_reg == ST_DRAIN) && drain_done;
  assign running = (state_reg == ST_IDLE) || (state_reg == ST_RUN_START) || (state_reg == ST_JOB) ||
      (state_reg == ST_EXPORT_RANGE) || (state_reg == ST_EXPORT_TAKE) ||
      (state_reg == ST_BUILD_RANGE) || (state_reg == ST_BUILD_CELLS) || (state_reg == ST_BUILD_TAKE);
  assign run_start = start_fire && (state_reg == ST_RUN_START);
  assign start_now = (state_reg == ST_IDLE) && head_valid && (head_cause == CAUSE_NONE) &&
      run_may_start && !not_loaded_run;
  assign abort_take = abort_req && !abort_busy_reg;
  // An export or a list build is taken once its range check has passed
  wire take_ready = head_valid && (head_cause == CAUSE_NONE) && global_idle;
  wire export_take = (state_reg == ST_EXPORT_TAKE) && take_ready && head_is_export &&
      !range_err_reg && atoms_loaded;
  wire build_take = (state_reg == ST_BUILD_TAKE) && take_ready && head_is_build &&
      !range_err_reg && atoms_loaded;
  assign nonrun_take = ((state_reg == ST_IDLE) && take_ready && !head_is_run &&
      !head_is_export && !head_is_build && !head_is_spread && !import_wait && !spread_wait &&
      !(head_needs_atoms && !atoms_loaded)) || export_take || build_take;
  assign pop = run_start || nonrun_take || spread_take;

  // The same as a nonrun_take of a FENCE
  wire fence_take = (state_reg == ST_IDLE) && take_ready && (head_kind == KIND_FENCE) &&
      spread_quiet;
  assign abort_end = (state_reg == ST_ABORT_END);

  // ==========================================================================
  // Error stop
  // ==========================================================================

  assign err_live = running || (state_reg == ST_ERR_WAIT) ||
      (state_reg == ST_DRAIN && !abort_busy_reg);
  assign head_starting = (state_reg == ST_RUN_START) || start_now;

  // A failure waits for the work before it. A younger run waits for the
  // older one to issue everything, and a head error for everything earlier.
  wire older_finished = !inflight[!err_tag_reg] || issued[!err_tag_reg];
  wire err_wait_done = (err_rank_reg == RANK_OLDER) ||
      ((err_rank_reg == RANK_YOUNGER) ? older_finished : global_idle);

  // An error that waits for earlier work takes effect once a run start in
  // progress is done, so that run_valid never stays up outside the start
  // state. The start handshake is the only one the run records.
  wire hold_start = head_starting && !run_start;

  // ==========================================================================
  // Grid check of a list build
  // ==========================================================================

  wire [GRID_DIM_W-1:0] grid_nx = grid_size[GRID_NX_LSB+:GRID_DIM_W];
  wire [GRID_DIM_W-1:0] grid_ny = grid_size[GRID_NY_LSB+:GRID_DIM_W];
  wire [GRID_DIM_W-1:0] grid_nz = grid_size[GRID_NZ_LSB+:GRID_DIM_W];
  wire [REACH_W-1:0] grid_reach = grid_ctrl[GRID_REACH_LSB+:REACH_W];
  wire [2:0] grid_periodic = grid_ctrl[GRID_PERIODIC_LSB+:3];

  // A periodic axis needs 2R + 1 cells
  wire [GRID_DIM_W-1:0] span = (grid_reach == 2'd2) ? 7'd5 : 7'd3;
  wire reach_bad = (grid_reach == 2'd0) || (grid_reach == 2'd3);

  function axis_bad;
    input [GRID_DIM_W-1:0] cells;
    input periodic;
    input [GRID_AXIS_W-1:0] low;
    input [GRID_AXIS_W-1:0] high;
    input [GRID_DIM_W-1:0] min_cells;
    begin
      axis_bad = (cells == {GRID_DIM_W{1'b0}}) || (cells > DIM_MAX) ||
          (periodic && cells < min_cells) || ({1'b0, low} >= cells) || ({1'b0, high} >= cells);
    end
  endfunction

  wire grid_bad = reach_bad || axis_bad(
      grid_nx,
      grid_periodic[0],
      home_lo[HOME_X_LSB+:GRID_AXIS_W],
      home_hi[HOME_X_LSB+:GRID_AXIS_W],
      span
  ) || axis_bad(
      grid_ny,
      grid_periodic[1],
      home_lo[HOME_Y_LSB+:GRID_AXIS_W],
      home_hi[HOME_Y_LSB+:GRID_AXIS_W],
      span
  ) || axis_bad(
      grid_nz,
      grid_periodic[2],
      home_lo[HOME_Z_LSB+:GRID_AXIS_W],
      home_hi[HOME_Z_LSB+:GRID_AXIS_W],
      span
  );

  // ==========================================================================
  // Spread take
  // ==========================================================================

  // A spread at the head is checked and taken beside runs in flight and
  // beside any job but LOAD_ATOMS or BUILD_LIST. It leaves the executing
  // index and the run chain as they are, so that a write error still names
  // the job and a run after it may overlap the run before it.
  wire spread_open = ((state_reg == ST_IDLE) || (state_reg == ST_JOB && !solo_job_reg)) &&
      !err_pending_reg;
  wire spread_head = head_valid && head_is_spread && (head_cause == CAUSE_NONE);
  wire spread_check = (spread_state_reg == SP_IDLE) && spread_head && spread_open &&
      !spread_valid_reg;
  wire spread_refused = (spread_state_reg == SP_TAKE) && (spread_range_err_reg || !atoms_loaded);
  wire spread_stop = (state_reg == ST_IDLE) && spread_head && spread_refused;

  // The list cursor numbers the spread before it leaves. It has passed it,
  // or it is held by a job that no run overlaps, so that the number taken
  // at the head cannot meet the number of a run still reading its list.
  wire spread_numbered = (list_offset != {QCNT_W{1'b0}}) || cursor_hold;
  assign spread_take = (spread_state_reg == SP_TAKE) && spread_head && spread_open &&
      spread_numbered && !spread_range_err_reg && atoms_loaded && spr_job_ready &&
      !spread_valid_reg;

  function axis_points_bad;
    input [SPREAD_K_W-1:0] points;
    begin
      axis_points_bad = (points < K_MIN) || (points > K_MAX);
    end
  endfunction

  wire spread_kx_bad = axis_points_bad(spread_grid_reg[SPREAD_KX_LSB+:SPREAD_K_W]);
  wire spread_ky_bad = axis_points_bad(spread_grid_reg[SPREAD_KY_LSB+:SPREAD_K_W]);
  wire spread_kz_bad = axis_points_bad(spread_grid_reg[SPREAD_KZ_LSB+:SPREAD_K_W]);

  always @(posedge clk) begin
    if (!rst_n) begin
      spread_state_reg      <= SP_IDLE;
      spread_first_over_reg <= 1'b0;
      spread_room_reg       <= {ATOM_CNT_W{1'b0}};
      spread_count_reg      <= {DESC_COUNT_W{1'b0}};
      spread_first_reg      <= {ATOM_W{1'b0}};
      spread_grid_reg       <= {SPREAD_GRID_W{1'b0}};
      spread_range_err_reg  <= 1'b0;
      spread_valid_reg      <= 1'b0;
    end else begin
      case (spread_state_reg)
        // First below ATOM_COUNT and the room above it, as for an export.
        // The grid is sampled here and handed over as checked.
        SP_IDLE: begin
          if (spread_check) begin
            spread_first_over_reg <=
                (head_npairs >= {{(DESC_NPAIRS_W - ATOM_CNT_W) {1'b0}}, atom_count});
            spread_room_reg <= atom_count - head_npairs[ATOM_CNT_W-1:0];
            spread_count_reg <= head_count;
            spread_first_reg <= head_npairs[ATOM_W-1:0];
            spread_grid_reg <= spread_grid[SPREAD_GRID_W-1:0];
            spread_state_reg <= SP_RANGE;
          end
        end

        // Count within the room, and the grid
        SP_RANGE: begin
          spread_range_err_reg <= spread_first_over_reg ||
              (spread_count_reg == {DESC_COUNT_W{1'b0}}) ||
              (spread_count_reg > {{(DESC_COUNT_W - ATOM_CNT_W) {1'b0}}, spread_room_reg}) ||
              spread_kx_bad || spread_ky_bad || spread_kz_bad;
          spread_state_reg <= SP_TAKE;
        end

        // A refused spread waits here for the sequencer to stop on it
        SP_TAKE: begin
          if (spread_take) begin
            spread_state_reg <= SP_IDLE;
          end
        end

        default: spread_state_reg <= SP_IDLE;
      endcase

      // The unit has room whenever a spread is taken, so the job is
      // accepted in the next cycle
      if (spread_take) begin
        spread_valid_reg <= 1'b1;
      end else if (spread_valid_reg && spr_job_ready) begin
        spread_valid_reg <= 1'b0;
      end

      // An abort drops a job not yet handed over, as the unit drops its
      // queued one
      if (abort_take) begin
        spread_state_reg <= SP_IDLE;
        spread_valid_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  wire [RING_SIZE_W-1:0] head_step = {1'b0, head_reg} + 1'b1;
  wire [RING_IDX_W-1:0] head_inc = (head_step == ring_size) ? {RING_IDX_W{1'b0}} :
      head_step[RING_IDX_W-1:0];

  // Completions since the last FENCE: runs when their last pair issues,
  // loads and stores when done, spreads with their last beat. The unit gives
  // no done pulse for a closing beat, so a spread that ends in a drain has
  // been sent in full and counts.
  wire [31:0] fence_step = {31'd0, run_done[0]} + {31'd0, run_done[1]} + {31'd0, job_done} +
      {31'd0, spr_done};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= ST_SWEEP_START;
      head_reg         <= {RING_IDX_W{1'b0}};
      abort_busy_reg   <= 1'b0;
      stopped_reg      <= 1'b0;
      prev_run_reg     <= 1'b0;
      solo_job_reg     <= 1'b0;
      guard_reg        <= {GUARD_W{1'b0}};
      drain_age_reg    <= {AGE_W{1'b0}};
      drain_reg        <= 1'b0;
      exec_index_reg   <= {RING_IDX_W{1'b0}};
      first_over_reg   <= 1'b0;
      room_reg         <= {ATOM_CNT_W{1'b0}};
      range_err_reg    <= 1'b0;
      grid_bad_reg     <= 1'b0;
      err_pending_reg  <= 1'b0;
      err_rank_reg     <= {RANK_W{1'b0}};
      err_cause_reg    <= CAUSE_NONE;
      err_index_reg    <= {RING_IDX_W{1'b0}};
      err_tag_reg      <= 1'b0;
      completed_reg    <= 32'd0;
      fence_count_reg  <= 32'd1;
      fence_fire_reg   <= 1'b0;
      fence_irq_reg    <= 1'b0;
      runs_started_reg <= 32'd0;
      run_valid_reg    <= 1'b0;
      sweep_start_reg  <= 1'b0;
      err_set_reg      <= 1'b0;
      err_clear_reg    <= 1'b0;
      irq_fence_reg    <= 1'b0;
      irq_abort_reg    <= 1'b0;
      gap_reset_reg    <= 1'b1;
      busy_reg         <= 1'b0;
      run_tag_reg      <= 1'b0;
      err_addr_reg     <= {ADDR_W{1'b0}};
    end else begin
      // Pulses last one cycle
      sweep_start_reg <= 1'b0;
      err_set_reg <= 1'b0;
      err_clear_reg <= 1'b0;
      irq_fence_reg <= 1'b0;
      irq_abort_reg <= 1'b0;
      guard_reg <= (guard_reg != {GUARD_W{1'b0}}) ? guard_reg - 1'b1 : guard_reg;
      drain_age_reg    <= drain_reg && (drain_age_reg != DRAIN_MIN) ? drain_age_reg + 1'b1 :
          drain_age_reg;
      fence_count_reg <= fence_count_reg + fence_step;

      // Requests withdrawn while draining
      if (drain_reg) begin
        run_valid_reg <= 1'b0;
      end

      // ----------------------------------------------------------------------
      // Descriptor sequence
      // ----------------------------------------------------------------------
      case (state_reg)
        ST_SWEEP_START: begin
          sweep_start_reg <= 1'b1;
          guard_reg       <= 2'd2;
          state_reg       <= ST_SWEEP_WAIT;
        end

        ST_SWEEP_WAIT: begin
          if (guard_reg == {GUARD_W{1'b0}} && !sweep_busy) begin
            state_reg <= abort_busy_reg ? ST_ABORT_END : ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (head_valid && head_cause != CAUSE_NONE) begin
            err_pending_reg <= 1'b1;
            err_rank_reg    <= RANK_HEAD;
            err_cause_reg   <= head_cause;
            err_index_reg   <= head_index;
            state_reg       <= ST_ERR_WAIT;
          end else if (head_valid && head_is_run) begin
            if (run_may_start && not_loaded_run) begin
              err_pending_reg <= 1'b1;
              err_rank_reg    <= RANK_HEAD;
              err_cause_reg   <= CAUSE_NOT_LOADED;
              err_index_reg   <= head_index;
              state_reg       <= ST_ERR_WAIT;
            end else if (start_now) begin
              run_valid_reg  <= 1'b1;
              run_tag_reg    <= start_tag;
              run_nlists_reg <= head_count;
              run_npairs_reg <= head_npairs;
              state_reg      <= ST_RUN_START;
            end
          end else if (head_valid && global_idle && !import_wait && !spread_wait) begin
            if (head_is_export) begin
              first_over_reg <= (head_npairs >= {{(DESC_NPAIRS_W - ATOM_CNT_W) {1'b0}}, atom_count});
              room_reg <= atom_count - head_npairs[ATOM_CNT_W-1:0];
              state_reg <= ST_EXPORT_RANGE;
            end else if (head_is_build) begin
              grid_bad_reg <= grid_bad;
              cells_xy_reg <= grid_nx * grid_ny;
              cells_nz_reg <= grid_nz;
              state_reg    <= ST_BUILD_RANGE;
            end else if (head_needs_atoms && !atoms_loaded) begin
              err_pending_reg <= 1'b1;
              err_rank_reg    <= RANK_HEAD;
              err_cause_reg   <= CAUSE_NOT_LOADED;
              err_index_reg   <= head_index;
              state_reg       <= ST_ERR_WAIT;
            end else if (head_kind != KIND_FENCE && !head_is_spread) begin
              state_reg <= ST_JOB;
            end
          end
        end

        ST_RUN_START: begin
          if (start_fire) begin
            runs_started_reg <= runs_started_reg + 1'b1;
            run_valid_reg    <= 1'b0;
            state_reg        <= err_pending_reg ? ST_ERR_WAIT : ST_IDLE;
          end
        end

        ST_JOB: begin
          if (job_done) begin
            state_reg <= ST_IDLE;
          end
        end

        // Export range: first below ATOM_COUNT, then count within the rest.
        // The room is only used when first is in range, so it never wraps,
        // and no first + count is formed.
        ST_EXPORT_RANGE: begin
          range_err_reg <= first_over_reg ||
              (head_count > {{(DESC_COUNT_W - ATOM_CNT_W) {1'b0}}, room_reg});
          state_reg <= ST_EXPORT_TAKE;
        end

        // Grid: nx ny nz at most CELLS_MAX
        ST_BUILD_RANGE: begin
          cells_reg <= cells_xy_reg * cells_nz_reg;
          state_reg <= ST_BUILD_CELLS;
        end

        ST_BUILD_CELLS: begin
          range_err_reg <= grid_bad_reg || (cells_reg > CELLS_LIMIT);
          state_reg <= ST_BUILD_TAKE;
        end

        // RANGE ranks before NOT_LOADED
        ST_EXPORT_TAKE, ST_BUILD_TAKE: begin
          if (range_err_reg || !atoms_loaded) begin
            err_pending_reg <= 1'b1;
            err_rank_reg    <= RANK_HEAD;
            err_cause_reg   <= range_err_reg ? CAUSE_RANGE : CAUSE_NOT_LOADED;
            err_index_reg   <= head_index;
            state_reg       <= ST_ERR_WAIT;
          end else if (export_take || build_take) begin
            state_reg <= ST_JOB;
          end
        end

        // Earlier work finishes, and may still report an earlier error
        ST_ERR_WAIT: begin
          if (err_wait_done) begin
            drain_reg     <= 1'b1;
            drain_age_reg <= {AGE_W{1'b0}};
            state_reg     <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (drain_done) begin
            drain_reg <= 1'b0;
            state_reg <= abort_busy_reg ? ST_SWEEP_START : ST_ERR_ADDR;
          end
        end

        // Address of the failing descriptor, one half per cycle
        ST_ERR_ADDR: begin
          {err_addr_carry_reg, err_addr_lo_reg} <= {1'b0, ring_base[31:0]} +
              {11'd0, err_index_reg, 5'd0};
          state_reg <= ST_ERR_REPORT;
        end

        ST_ERR_REPORT: begin
          err_addr_reg <= {ring_base[63:32] + {31'd0, err_addr_carry_reg}, err_addr_lo_reg};
          err_set_reg  <= 1'b1;
          head_reg     <= err_index_reg;
          stopped_reg  <= 1'b1;
          state_reg    <= ST_STOPPED;
        end

        ST_STOPPED: begin
        end

        ST_ABORT_END: begin
          err_clear_reg   <= 1'b1;
          irq_abort_reg   <= 1'b1;
          abort_busy_reg  <= 1'b0;
          stopped_reg     <= 1'b0;
          err_pending_reg <= 1'b0;
          state_reg       <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase

      // A refused spread stops at the head. RANGE ranks before NOT_LOADED.
      // This sits outside the chain above, which is long enough already.
      if (spread_stop) begin
        err_pending_reg <= 1'b1;
        err_rank_reg    <= RANK_HEAD;
        err_cause_reg   <= spread_range_err_reg ? CAUSE_RANGE : CAUSE_NOT_LOADED;
        err_index_reg   <= head_index;
        state_reg       <= ST_ERR_WAIT;
      end

      // FENCE counts and interrupt, one cycle after the take, because the
      // head decode and the COMPLETED add do not fit in one cycle. The count
      // added holds the completions of the take cycle, and those of the next
      // cycle go to the next FENCE.
      fence_fire_reg <= fence_take;
      fence_irq_reg  <= head_irq;
      if (fence_fire_reg) begin
        completed_reg   <= completed_reg + fence_count_reg;
        fence_count_reg <= 32'd1 + fence_step;
        irq_fence_reg   <= fence_irq_reg;
      end

      // ----------------------------------------------------------------------
      // Descriptor taken
      // ----------------------------------------------------------------------
      if (pop) begin
        head_reg <= head_inc;
      end
      if (nonrun_take) begin
        exec_index_reg <= head_index;
        prev_run_reg   <= 1'b0;
        solo_job_reg   <= (head_kind == KIND_ATOMS) || head_is_build;
      end
      if (run_start) begin
        prev_run_reg <= 1'b1;
      end

      // ----------------------------------------------------------------------
      // Error stop, earliest descriptor first
      // ----------------------------------------------------------------------
      if (new_wins) begin
        err_pending_reg <= 1'b1;
        err_rank_reg    <= new_rank;
        err_cause_reg   <= new_cause;
        err_index_reg   <= new_index;
        err_tag_reg     <= new_tag;
      end
      if (new_wins && state_reg != ST_DRAIN) begin
        if (new_at_once) begin
          drain_reg     <= 1'b1;
          drain_age_reg <= {AGE_W{1'b0}};
          state_reg     <= ST_DRAIN;
        end else if (!hold_start) begin
          // The wait starts again for the new error, so a drain that the
          // error wait begins in this cycle is dropped.
          drain_reg <= 1'b0;
          state_reg <= ST_ERR_WAIT;
        end
      end

      // ----------------------------------------------------------------------
      // Abort, from any state
      // ----------------------------------------------------------------------
      if (abort_take) begin
        head_reg        <= {RING_IDX_W{1'b0}};
        abort_busy_reg  <= 1'b1;
        err_pending_reg <= 1'b0;
        prev_run_reg    <= 1'b0;
        drain_reg       <= 1'b1;
        drain_age_reg   <= {AGE_W{1'b0}};
        state_reg       <= ST_DRAIN;
      end

      // ----------------------------------------------------------------------
      // Status
      // ----------------------------------------------------------------------
      // A ring stopped on an error still holds the failing descriptor, so it
      // stays busy while the head differs from the tail.
      busy_reg <= (head_reg != ring_tail) || (|inflight) || abort_busy_reg || !spread_quiet ||
          (state_reg != ST_IDLE && state_reg != ST_SWEEP_START && state_reg != ST_SWEEP_WAIT &&
          state_reg != ST_STOPPED);
      gap_reset_reg <= !busy_reg || nonrun_take;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ring_head = head_reg;
  assign status_busy = busy_reg;
  assign status_abort_busy = abort_busy_reg;
  assign status_stopped = stopped_reg;
  assign status_sweep = (state_reg == ST_SWEEP_START) || (state_reg == ST_SWEEP_WAIT);
  assign err_set = err_set_reg;
  assign err_cause = err_cause_reg;
  assign err_addr = err_addr_reg;
  assign err_clear = err_clear_reg;
  assign irq_fence_set = irq_fence_reg;
  assign irq_abort_set = irq_abort_reg;
  assign completed = completed_reg;
  assign runs_started = runs_started_reg;
  assign evt_gap_reset = gap_reset_reg;

  assign drain = drain_reg;
  assign sweep_start = sweep_start_reg;
  assign run_valid = run_valid_reg;
  assign run_tag = run_tag_reg;
  assign run_nlists = run_nlists_reg;
  assign run_npairs = run_npairs_reg;
  assign spr_job_valid = spread_valid_reg && !abort_take;
  assign spr_job_first = spread_first_reg;
  assign spr_job_count = spread_count_reg[ATOM_CNT_W-1:0];
  assign spr_job_grid = spread_grid_reg;
  assign spr_abort = abort_take;
  assign err_pending = err_pending_reg;
  assign err_rank = err_rank_reg;
  assign exec_index = exec_index_reg;

endmodule
