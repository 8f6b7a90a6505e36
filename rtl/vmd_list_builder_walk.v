// ============================================================================
// vmd_list_builder_walk.v : cell walk, row reads and chunk issue
// ============================================================================

module vmd_list_builder_walk (
    clk,
    rst_n,
    start,
    start_cell_addr,
    start_excl_addr,
    start_excl,
    grid_size,
    grid_ctrl,
    home_lo,
    home_hi,
    atom_count,
    drain,
    brd_req_valid,
    brd_req_ready,
    brd_req_addr,
    brd_req_beats,
    brd_valid,
    brd_ready,
    brd_data,
    brd_err,
    row_valid,
    row_ready,
    row_data,
    row_err,
    bld_rd_valid,
    bld_rd_row,
    ck_valid,
    ck_lane_valid,
    ck_ipos_load,
    ck_ipos_bank,
    ck_i_first,
    ck_tag,
    credit_return,
    walk_err_valid,
    walk_err_cause,
    walk_idle
);

  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam CELL_FIELD_W = 16;
  localparam TABLE_BEATS_W = 9;
  localparam HALF_W = 32;
  localparam RANGE_IDX_W = 6;
  localparam RANGE_ADDR_W = RANGE_IDX_W + 1;
  localparam RANGE_W = ATOM_W + ATOM_CNT_W;

  // Walk states
  localparam STATE_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_SETUP = 3'd1;
  localparam ST_FILL = 3'd2;
  localparam ST_WALK = 3'd3;
  localparam ST_SINK = 3'd4;
  localparam SETUP_STEPS = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Job, sampled at start. Both addresses are 64-byte aligned.
  input wire start;
  input wire [ADDR_W-1:0] start_cell_addr;
  input wire [ADDR_W-1:0] start_excl_addr;
  input wire start_excl;
  // Reserved register bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire drain;

  // Cell table and exclusion row reads
  output wire brd_req_valid;
  input wire brd_req_ready;
  output wire [ADDR_W-1:0] brd_req_addr;
  output wire [JOB_BEATS_W-1:0] brd_req_beats;
  input wire brd_valid;
  output wire brd_ready;
  input wire [BEAT_W-1:0] brd_data;
  input wire brd_err;

  // Exclusion rows to the packer
  output wire row_valid;
  input wire row_ready;
  output wire [BEAT_W-1:0] row_data;
  output wire row_err;

  // Atom store reads
  output wire [NUM_BANKS-1:0] bld_rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;

  // Chunks, aligned with the bank data
  output wire ck_valid;
  output wire [NUM_BANKS-1:0] ck_lane_valid;
  output wire ck_ipos_load;
  output wire [BANK_IDX_W-1:0] ck_ipos_bank;
  output wire ck_i_first;
  output wire [LB_TAG_W-1:0] ck_tag;
  input wire credit_return;

  // Status
  output wire walk_err_valid;
  output wire [CAUSE_W-1:0] walk_err_cause;
  output wire walk_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  reg  [      STATE_W-1:0] state_reg;
  reg  [      STATE_W-1:0] state_next;
  reg  [              1:0] setup_step_reg;
  wire                     begin_job;
  wire                     live;
  wire                     setup_done;
  wire                     cells_clear;

  // Sampled job
  reg  [       ADDR_W-1:0] cell_addr_reg;
  reg  [       ADDR_W-1:0] excl_addr_reg;
  reg                      excl_reg;
  reg  [   GRID_DIM_W-1:0] nx_reg;
  reg  [   GRID_DIM_W-1:0] ny_reg;
  reg  [   GRID_DIM_W-1:0] nz_reg;
  reg  [      REACH_W-1:0] reach_reg;
  reg  [              2:0] periodic_reg;
  reg  [  GRID_AXIS_W-1:0] lo_x_reg;
  reg  [  GRID_AXIS_W-1:0] lo_y_reg;
  reg  [  GRID_AXIS_W-1:0] lo_z_reg;
  reg  [  GRID_AXIS_W-1:0] hi_x_reg;
  reg  [  GRID_AXIS_W-1:0] hi_y_reg;
  reg  [  GRID_AXIS_W-1:0] hi_z_reg;
  reg  [   ATOM_CNT_W-1:0] atom_count_reg;
  reg  [   CELL_CNT_W-1:0] nxny_reg;
  reg  [   CELL_CNT_W-1:0] ncells_reg;
  reg  [   CELL_IDX_W-1:0] base_y_reg;
  reg  [   CELL_IDX_W-1:0] base_z_reg;
  reg  [   CELL_IDX_W-1:0] home_base_reg;
  wire                     home_empty;
  wire [TABLE_BEATS_W-1:0] table_beats;

  // Read jobs and landed beats
  reg                      req_valid_reg;
  reg  [       ADDR_W-1:0] req_addr_reg;
  reg  [  JOB_BEATS_W-1:0] req_beats_reg;
  reg                      ex_stage_valid_reg;
  reg  [       HALF_W-1:0] ex_stage_lo_reg;
  reg                      ex_stage_carry_reg;
  reg  [ CELL_FIELD_W-1:0] ex_stage_beats_reg;
  reg  [TABLE_BEATS_W-1:0] table_left_reg;
  reg  [  JOB_BEATS_W-1:0] pending_beats_reg;
  wire [         HALF_W:0] ex_sum;
  wire                     ex_move;
  wire                     req_accept;
  wire                     beat_accept;
  wire                     beat_take;
  wire                     table_phase;
  wire                     row_phase;
  wire                     row_take;
  wire                     fill_valid;

  // Cell unit
  wire                     table_ok;
  wire                     table_fail;
  wire [      CAUSE_W-1:0] table_cause;
  wire                     excl_valid;
  wire                     excl_ready;
  wire [ CELL_FIELD_W-1:0] excl_first;
  wire [ CELL_FIELD_W-1:0] excl_count;
  wire                     range_rd_en;
  wire [ RANGE_ADDR_W-1:0] range_rd_addr;
  wire [      RANGE_W-1:0] range_rd_data;
  wire [              1:0] range_ready;
  wire [              1:0] range_release;
  wire [     2*ATOM_W-1:0] range_first;
  wire [ 2*ATOM_CNT_W-1:0] range_count;
  wire [2*RANGE_IDX_W-1:0] range_total;
  wire                     loader_done;

  // Chunks
  wire                     walk_end;
  wire                     chunks_idle;

  // ==========================================================================
  // Control state
  // ==========================================================================

  assign begin_job   = (state_reg == ST_IDLE) && start && !drain;
  assign live        = rst_n && !drain;
  assign setup_done  = (state_reg == ST_SETUP) && (setup_step_reg == SETUP_STEPS);
  assign cells_clear = drain || (state_reg == ST_IDLE) || (state_reg == ST_SETUP);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (setup_done) begin
          state_next = ST_FILL;
        end
      end
      ST_FILL: begin
        if (table_fail) begin
          state_next = ST_SINK;
        end else if (table_ok) begin
          state_next = ST_WALK;
        end
      end
      ST_WALK: begin
        if (walk_end) begin
          state_next = ST_IDLE;
        end
      end
      // The beats of every accepted job are taken and dropped.
      ST_SINK: begin
        if (!req_valid_reg && pending_beats_reg == 0) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
    if (drain) begin
      state_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      setup_step_reg <= 2'd0;
    end else begin
      state_reg <= state_next;
      if (state_reg == ST_SETUP) begin
        setup_step_reg <= setup_step_reg + 1'b1;
      end else begin
        setup_step_reg <= 2'd0;
      end
    end
  end

  // ==========================================================================
  // Job sampling and grid setup
  // ==========================================================================

  always @(posedge clk) begin
    if (begin_job) begin
      cell_addr_reg  <= start_cell_addr;
      excl_addr_reg  <= start_excl_addr;
      excl_reg       <= start_excl;
      nx_reg         <= grid_size[GRID_NX_LSB+:GRID_DIM_W];
      ny_reg         <= grid_size[GRID_NY_LSB+:GRID_DIM_W];
      nz_reg         <= grid_size[GRID_NZ_LSB+:GRID_DIM_W];
      reach_reg      <= grid_ctrl[GRID_REACH_LSB+:REACH_W];
      periodic_reg   <= grid_ctrl[GRID_PERIODIC_LSB+:3];
      lo_x_reg       <= home_lo[HOME_X_LSB+:GRID_AXIS_W];
      lo_y_reg       <= home_lo[HOME_Y_LSB+:GRID_AXIS_W];
      lo_z_reg       <= home_lo[HOME_Z_LSB+:GRID_AXIS_W];
      hi_x_reg       <= home_hi[HOME_X_LSB+:GRID_AXIS_W];
      hi_y_reg       <= home_hi[HOME_Y_LSB+:GRID_AXIS_W];
      hi_z_reg       <= home_hi[HOME_Z_LSB+:GRID_AXIS_W];
      atom_count_reg <= atom_count;
    end
  end

  // Cell count and the index of the first home cell, one product per step
  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      case (setup_step_reg)
        2'd0: begin
          nxny_reg   <= nx_reg * ny_reg;
          base_y_reg <= lo_y_reg * nx_reg;
        end
        2'd1: begin
          ncells_reg <= nxny_reg * nz_reg;
          base_z_reg <= lo_z_reg * nxny_reg[CELL_IDX_W-1:0];
        end
        default: begin
          home_base_reg <= {{(CELL_IDX_W - GRID_AXIS_W) {1'b0}}, lo_x_reg} + base_y_reg + base_z_reg;
        end
      endcase
    end
  end

  assign home_empty = (lo_x_reg > hi_x_reg) || (lo_y_reg > hi_y_reg) || (lo_z_reg > hi_z_reg);
  assign table_beats = ncells_reg[CELL_CNT_W-1:4] + {{(TABLE_BEATS_W - 1) {1'b0}}, |ncells_reg[3:0]};

  // ==========================================================================
  // Read jobs
  // ==========================================================================

  // The cell table job goes first. Each non-empty home cell then asks for its
  // atoms' rows, the low half of the address added first and its carry a
  // cycle later.
  assign excl_ready = !excl_reg || !ex_stage_valid_reg;
  assign ex_sum     = {1'b0, excl_addr_reg[HALF_W-1:0]} +
      {{(HALF_W - CELL_FIELD_W - BEAT_BYTES_LOG2 + 1) {1'b0}}, excl_first, {BEAT_BYTES_LOG2{1'b0}}};
  assign ex_move    = ex_stage_valid_reg && !req_valid_reg &&
      ((state_reg == ST_FILL) || (state_reg == ST_WALK));
  assign req_accept = req_valid_reg && brd_req_ready;

  always @(posedge clk) begin
    if (!rst_n || drain || (state_reg == ST_IDLE)) begin
      ex_stage_valid_reg <= 1'b0;
    end else if (excl_valid && excl_ready && excl_reg) begin
      ex_stage_valid_reg <= 1'b1;
    end else if (ex_move) begin
      ex_stage_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (excl_valid && excl_ready) begin
      ex_stage_lo_reg    <= ex_sum[HALF_W-1:0];
      ex_stage_carry_reg <= ex_sum[HALF_W];
      ex_stage_beats_reg <= excl_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      req_valid_reg <= 1'b0;
    end else if (setup_done) begin
      req_valid_reg <= 1'b1;
    end else if (ex_move) begin
      req_valid_reg <= 1'b1;
    end else if (brd_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (setup_done) begin
      req_addr_reg  <= cell_addr_reg;
      req_beats_reg <= {{(JOB_BEATS_W - TABLE_BEATS_W) {1'b0}}, table_beats};
    end else if (ex_move) begin
      req_addr_reg  <= {excl_addr_reg[ADDR_W-1:HALF_W] + ex_stage_carry_reg, ex_stage_lo_reg};
      req_beats_reg <= {{(JOB_BEATS_W - CELL_FIELD_W) {1'b0}}, ex_stage_beats_reg};
    end
  end

  // ==========================================================================
  // Landed beats
  // ==========================================================================

  // Table beats land first and go to the cell RAM, one a cycle. The rows
  // after them pass to the packer once the whole table has passed its checks.
  // The counts take beats without the drain, which clears them anyway, to keep
  // the drain input off their adders.
  assign beat_accept = ((state_reg == ST_FILL || state_reg == ST_WALK) &&
      (table_phase || (row_phase && row_ready))) || (state_reg == ST_SINK);
  assign beat_take = brd_valid && beat_accept;
  assign table_phase = (table_left_reg != 0);
  assign row_phase = ((state_reg == ST_FILL) || (state_reg == ST_WALK)) && !table_phase && table_ok;
  assign row_take = row_phase && brd_valid && row_ready;
  assign fill_valid = beat_take && table_phase && (state_reg == ST_FILL);

  always @(posedge clk) begin
    if (!rst_n || drain || (state_reg == ST_IDLE)) begin
      table_left_reg    <= {TABLE_BEATS_W{1'b0}};
      pending_beats_reg <= {JOB_BEATS_W{1'b0}};
    end else begin
      if (setup_done) begin
        table_left_reg <= table_beats;
      end else if (beat_take && table_phase) begin
        table_left_reg <= table_left_reg - 1'b1;
      end
      pending_beats_reg <= pending_beats_reg + (req_accept ? req_beats_reg : {JOB_BEATS_W{1'b0}}) -
          {{(JOB_BEATS_W - 1) {1'b0}}, beat_take};
    end
  end

  // ==========================================================================
  // Cell RAM, checks and range tables
  // ==========================================================================

  vmd_list_builder_cells u_cells (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (cells_clear),
      .grid_nx      (nx_reg),
      .grid_ny      (ny_reg),
      .grid_nz      (nz_reg),
      .grid_nxny    (nxny_reg),
      .grid_ncells  (ncells_reg),
      .reach        (reach_reg),
      .periodic     (periodic_reg),
      .home_lo_x    (lo_x_reg),
      .home_lo_y    (lo_y_reg),
      .home_lo_z    (lo_z_reg),
      .home_hi_x    (hi_x_reg),
      .home_hi_y    (hi_y_reg),
      .home_hi_z    (hi_z_reg),
      .home_empty   (home_empty),
      .home_base    (home_base_reg),
      .atom_count   (atom_count_reg),
      .fill_valid   (fill_valid),
      .fill_data    (brd_data),
      .fill_err     (brd_err),
      .table_ok     (table_ok),
      .table_fail   (table_fail),
      .table_cause  (table_cause),
      .excl_valid   (excl_valid),
      .excl_ready   (excl_ready),
      .excl_first   (excl_first),
      .excl_count   (excl_count),
      .range_rd_en  (range_rd_en),
      .range_rd_addr(range_rd_addr),
      .range_rd_data(range_rd_data),
      .range_ready  (range_ready),
      .range_release(range_release),
      .range_first  (range_first),
      .range_count  (range_count),
      .range_total  (range_total),
      .loader_done  (loader_done)
  );

  // ==========================================================================
  // Range items and chunks
  // ==========================================================================

  vmd_list_builder_chunks #(
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_chunks (
      .clk          (clk),
      .rst_n        (rst_n),
      .drain        (drain),
      .clear        (drain || (state_reg == ST_IDLE)),
      .active       (state_reg == ST_WALK),
      .begin_job    (begin_job),
      .excl         (excl_reg),
      .row_take     (row_take),
      .range_rd_en  (range_rd_en),
      .range_rd_addr(range_rd_addr),
      .range_rd_data(range_rd_data),
      .range_ready  (range_ready),
      .range_release(range_release),
      .range_first  (range_first),
      .range_count  (range_count),
      .range_total  (range_total),
      .loader_done  (loader_done),
      .bld_rd_valid (bld_rd_valid),
      .bld_rd_row   (bld_rd_row),
      .ck_valid     (ck_valid),
      .ck_lane_valid(ck_lane_valid),
      .ck_ipos_load (ck_ipos_load),
      .ck_ipos_bank (ck_ipos_bank),
      .ck_i_first   (ck_i_first),
      .ck_tag       (ck_tag),
      .credit_return(credit_return),
      .walk_end     (walk_end),
      .chunks_idle  (chunks_idle)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign brd_req_valid = live && req_valid_reg;
  assign brd_req_addr = req_addr_reg;
  assign brd_req_beats = req_beats_reg;
  assign brd_ready = live && beat_accept;

  assign row_valid = live && row_phase && brd_valid;
  assign row_data = brd_data;
  assign row_err = brd_err;

  assign walk_err_valid = live && table_fail && (state_reg == ST_FILL);
  assign walk_err_cause = table_cause;
  assign walk_idle = (state_reg == ST_IDLE) && chunks_idle;

endmodule
