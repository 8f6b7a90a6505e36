// ============================================================================
// vmd_list_builder_cells.v : cell RAM, table checks and range tables
// ============================================================================

module vmd_list_builder_cells (
    clk,
    rst_n,
    clear,
    grid_nx,
    grid_ny,
    grid_nz,
    grid_nxny,
    grid_ncells,
    reach,
    periodic,
    home_lo_x,
    home_lo_y,
    home_lo_z,
    home_hi_x,
    home_hi_y,
    home_hi_z,
    home_empty,
    home_base,
    atom_count,
    fill_valid,
    fill_data,
    fill_err,
    table_ok,
    table_fail,
    table_cause,
    excl_valid,
    excl_ready,
    excl_first,
    excl_count,
    range_rd_en,
    range_rd_addr,
    range_rd_data,
    range_ready,
    range_release,
    range_first,
    range_count,
    range_total,
    loader_done
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam CELL_ROWS = CELLS_MAX / CELLS_PER_BEAT;
  localparam CELL_ROW_W = 8;
  localparam CELL_WORD_W = 4;
  localparam CELL_FIELD_W = 16;
  localparam SUM_W = CELL_FIELD_W + 1;

  // Up to 3 + 12 x 5 ranges per home cell in each of two tables
  localparam RANGE_IDX_W = 6;
  localparam RANGE_ADDR_W = RANGE_IDX_W + 1;
  localparam RANGE_DEPTH = 2 << RANGE_IDX_W;
  localparam RANGE_W = ATOM_W + ATOM_CNT_W;

  // Signed cell offsets and coordinates
  localparam OFF_W = 3;
  localparam COORD_W = GRID_DIM_W + 1;

  // Loader states
  localparam LD_STATE_W = 3;
  localparam LD_IDLE = 3'd0;
  localparam LD_WAIT_BUF = 3'd1;
  localparam LD_OWN_WAIT = 3'd2;
  localparam LD_ROWS = 3'd3;
  localparam LD_FLUSH = 3'd4;
  localparam LD_DONE = 3'd5;

  // Exclusion entry states
  localparam EX_STATE_W = 2;
  localparam EX_IDLE = 2'd0;
  localparam EX_READ = 2'd1;
  localparam EX_DATA = 2'd2;
  localparam EX_DONE = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Grid, sampled by the walker at start
  input wire [GRID_DIM_W-1:0] grid_nx;
  input wire [GRID_DIM_W-1:0] grid_ny;
  input wire [GRID_DIM_W-1:0] grid_nz;
  // nx ny reaches 4,096 only with nz = 1, where no plane step is taken
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CELL_CNT_W-1:0] grid_nxny;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CELL_CNT_W-1:0] grid_ncells;
  input wire [REACH_W-1:0] reach;
  input wire [2:0] periodic;
  input wire [GRID_AXIS_W-1:0] home_lo_x;
  input wire [GRID_AXIS_W-1:0] home_lo_y;
  input wire [GRID_AXIS_W-1:0] home_lo_z;
  input wire [GRID_AXIS_W-1:0] home_hi_x;
  input wire [GRID_AXIS_W-1:0] home_hi_y;
  input wire [GRID_AXIS_W-1:0] home_hi_z;
  input wire home_empty;
  input wire [CELL_IDX_W-1:0] home_base;
  input wire [ATOM_CNT_W-1:0] atom_count;

  // Cell table beats
  input wire fill_valid;
  input wire [BEAT_W-1:0] fill_data;
  input wire fill_err;
  output wire table_ok;
  output wire table_fail;
  output wire [CAUSE_W-1:0] table_cause;

  // Home cell entries for the exclusion jobs, in walk order, empty ones left out
  output wire excl_valid;
  input wire excl_ready;
  output wire [CELL_FIELD_W-1:0] excl_first;
  output wire [CELL_FIELD_W-1:0] excl_count;

  // Range tables
  input wire range_rd_en;
  input wire [RANGE_ADDR_W-1:0] range_rd_addr;
  output wire [RANGE_W-1:0] range_rd_data;
  output wire [1:0] range_ready;
  input wire [1:0] range_release;
  output wire [2*ATOM_W-1:0] range_first;
  output wire [2*ATOM_CNT_W-1:0] range_count;
  output wire [2*RANGE_IDX_W-1:0] range_total;
  output wire loader_done;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Fill and checks
  reg         [    CELL_ROW_W-1:0] fill_row_reg;
  reg                              check_valid_reg;
  reg                              check_err_reg;
  reg         [CELLS_PER_BEAT-1:0] check_bad_reg;
  reg                              check_last_reg;
  reg         [      CELL_ROW_W:0] ok_rows_reg;
  reg                              table_ok_reg;
  reg                              table_fail_reg;
  reg                              failed_reg;
  reg         [       CAUSE_W-1:0] table_cause_reg;
  // At most 4,096 cells, so the top bit of the last index is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [    CELL_CNT_W-1:0] last_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [    CELL_ROW_W-1:0] last_row;
  wire        [CELLS_PER_BEAT-1:0] entry_bad;
  wire        [CELLS_PER_BEAT-1:0] tail_mask;
  wire                             check_any;

  // Cell RAM port
  wire                             cell_rd_en;
  wire        [    CELL_ROW_W-1:0] cell_rd_row;
  wire        [        BEAT_W-1:0] cell_rd_data;
  reg         [   CELL_WORD_W-1:0] cell_word_reg;
  wire        [        CELL_W-1:0] cell_entry;
  wire        [  CELL_FIELD_W-1:0] entry_first;
  wire        [  CELL_FIELD_W-1:0] entry_count;

  // Exclusion entries
  reg         [    EX_STATE_W-1:0] ex_state_reg;
  reg         [   GRID_AXIS_W-1:0] ex_x_reg;
  reg         [   GRID_AXIS_W-1:0] ex_y_reg;
  reg         [   GRID_AXIS_W-1:0] ex_z_reg;
  reg         [    CELL_IDX_W-1:0] ex_index_reg;
  reg         [    CELL_IDX_W-1:0] ex_row_base_reg;
  reg         [    CELL_IDX_W-1:0] ex_plane_base_reg;
  reg                              ex_out_valid_reg;
  reg         [  CELL_FIELD_W-1:0] ex_first_reg;
  reg         [  CELL_FIELD_W-1:0] ex_count_reg;
  wire                             ex_landed;
  wire                             ex_want;
  wire                             ex_read;
  wire                             ex_last;
  wire        [    CELL_IDX_W-1:0] ex_next_row;
  wire        [    CELL_IDX_W-1:0] ex_next_plane;

  // Loader generator
  reg         [    LD_STATE_W-1:0] ld_state_reg;
  reg                              ld_buf_reg;
  reg         [   GRID_AXIS_W-1:0] ld_x_reg;
  reg         [   GRID_AXIS_W-1:0] ld_y_reg;
  reg         [   GRID_AXIS_W-1:0] ld_z_reg;
  reg signed  [         OFF_W-1:0] gen_dx_reg;
  reg signed  [         OFF_W-1:0] gen_dy_reg;
  reg signed  [         OFF_W-1:0] gen_dz_reg;
  reg                              gen_marker_reg;
  wire signed [         OFF_W-1:0] reach_pos;
  wire signed [         OFF_W-1:0] reach_neg;
  wire                             gen_emit;
  wire                             gen_own;
  wire                             gen_last;
  wire                             home_last;

  // Loader pipeline: coordinates, products, index, entry
  reg                              s1_valid_reg;
  reg                              s1_marker_reg;
  reg                              s1_own_reg;
  reg                              s1_exists_reg;
  reg         [   GRID_AXIS_W-1:0] s1_x_reg;
  reg         [   GRID_AXIS_W-1:0] s1_y_reg;
  reg         [   GRID_AXIS_W-1:0] s1_z_reg;
  reg                              s2_valid_reg;
  reg                              s2_marker_reg;
  reg                              s2_own_reg;
  reg                              s2_exists_reg;
  reg         [   GRID_AXIS_W-1:0] s2_x_reg;
  reg         [    CELL_IDX_W-1:0] s2_py_reg;
  reg         [    CELL_IDX_W-1:0] s2_pz_reg;
  reg                              s3_valid_reg;
  reg                              s3_marker_reg;
  reg                              s3_own_reg;
  reg                              s3_exists_reg;
  reg                              s4_valid_reg;
  reg                              s4_marker_reg;
  reg                              s4_own_reg;
  reg                              s4_exists_reg;
  reg         [  CELL_FIELD_W-1:0] s4_first_reg;
  reg         [  CELL_FIELD_W-1:0] s4_count_reg;
  wire        [       COORD_W-1:0] x_sum;
  wire        [       COORD_W-1:0] y_sum;
  wire        [       COORD_W-1:0] z_sum;
  wire        [   GRID_AXIS_W-1:0] x_wrap;
  wire        [   GRID_AXIS_W-1:0] y_wrap;
  wire        [   GRID_AXIS_W-1:0] z_wrap;
  wire                             x_exists;
  wire                             y_exists;
  wire                             z_exists;
  wire        [    CELL_IDX_W-1:0] s2_index;
  wire                             ld_read;
  wire                             pipe_busy;

  // Merge stage and range RAM writes
  reg                              cur_valid_reg;
  reg         [        ATOM_W-1:0] cur_start_reg;
  reg         [    ATOM_CNT_W-1:0] cur_end_reg;
  reg         [   RANGE_IDX_W-1:0] range_n_reg;
  reg         [        ATOM_W-1:0] own_first_reg;
  reg         [    ATOM_CNT_W-1:0] own_count_reg;
  wire                             s4_cell;
  wire                             s4_joins;
  wire        [    ATOM_CNT_W-1:0] s4_end;
  wire                             range_wr_en;
  wire        [    ATOM_CNT_W-1:0] cur_len;

  // Table handover
  reg         [               1:0] ready_reg;
  reg         [        ATOM_W-1:0] meta_first_reg    [0:1];
  reg         [    ATOM_CNT_W-1:0] meta_count_reg    [0:1];
  reg         [   RANGE_IDX_W-1:0] meta_total_reg    [0:1];
  reg                              loader_done_reg;
  wire                             ld_finish;
  wire                             own_empty;

  // ==========================================================================
  // Fill and entry checks
  // ==========================================================================

  assign last_cell = grid_ncells - 1'b1;
  assign last_row  = last_cell[CELL_IDX_W-1:CELL_WORD_W];
  assign tail_mask = {CELLS_PER_BEAT{1'b1}} >> (~last_cell[CELL_WORD_W-1:0]);

  // Entries past the last cell in the final beat are ignored.
  genvar entry;
  generate
    for (entry = 0; entry < CELLS_PER_BEAT; entry = entry + 1) begin : g_entry
      wire [CELL_FIELD_W-1:0] first = fill_data[entry*CELL_W+CELL_FIRST_LSB+:CELL_FIELD_W];
      wire [CELL_FIELD_W-1:0] count = fill_data[entry*CELL_W+CELL_COUNT_LSB+:CELL_FIELD_W];
      wire [SUM_W-1:0] sum = {1'b0, first} + {1'b0, count};
      wire in_grid = (fill_row_reg != last_row) || tail_mask[entry];
      assign entry_bad[entry] = in_grid && (sum > {{(SUM_W - ATOM_CNT_W) {1'b0}}, atom_count});
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_row_reg    <= {CELL_ROW_W{1'b0}};
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= fill_valid;
      if (fill_valid) begin
        fill_row_reg <= fill_row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      check_err_reg  <= fill_err;
      check_bad_reg  <= entry_bad;
      check_last_reg <= (fill_row_reg == last_row);
    end
  end

  // A read error fails every entry of its beat, so it ranks first.
  assign check_any = check_err_reg || (|check_bad_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ok_rows_reg    <= {(CELL_ROW_W + 1) {1'b0}};
      table_ok_reg   <= 1'b0;
      table_fail_reg <= 1'b0;
      failed_reg     <= 1'b0;
    end else begin
      table_fail_reg <= 1'b0;
      if (check_valid_reg && !failed_reg && !table_ok_reg) begin
        if (check_any) begin
          failed_reg     <= 1'b1;
          table_fail_reg <= 1'b1;
        end else begin
          ok_rows_reg <= ok_rows_reg + 1'b1;
          if (check_last_reg) begin
            table_ok_reg <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (check_valid_reg && check_any) begin
      table_cause_reg <= check_err_reg ? CAUSE_AXI_READ : CAUSE_INDEX;
    end
  end

  // ==========================================================================
  // Cell RAM
  // ==========================================================================

  // One row holds the 16 entries of one landed beat. The loader owns the read
  // port whenever it reads, and the exclusion entries take the idle cycles.
  assign cell_rd_en = ld_read || ex_read;
  assign cell_rd_row = ld_read ? s2_index[CELL_IDX_W-1:CELL_WORD_W] :
      ex_index_reg[CELL_IDX_W-1:CELL_WORD_W];

  vmd_ram_1r1w #(
      .DEPTH (CELL_ROWS),
      .WIDTH (BEAT_W),
      .ADDR_W(CELL_ROW_W)
  ) u_cell_ram (
      .clk    (clk),
      .rd_en  (cell_rd_en),
      .rd_addr(cell_rd_row),
      .rd_data(cell_rd_data),
      .wr_en  (fill_valid),
      .wr_addr(fill_row_reg),
      .wr_data(fill_data)
  );

  always @(posedge clk) begin
    if (cell_rd_en) begin
      cell_word_reg <= ld_read ? s2_index[CELL_WORD_W-1:0] : ex_index_reg[CELL_WORD_W-1:0];
    end
  end

  assign cell_entry = cell_rd_data[cell_word_reg*CELL_W+:CELL_W];
  assign entry_first = cell_entry[CELL_FIRST_LSB+:CELL_FIELD_W];
  assign entry_count = cell_entry[CELL_COUNT_LSB+:CELL_FIELD_W];

  // ==========================================================================
  // Exclusion entries
  // ==========================================================================

  // Home cells are visited in walk order, each read once its beat has passed
  // the checks.
  assign ex_landed = ({1'b0, ex_index_reg} < {ok_rows_reg, {CELL_WORD_W{1'b0}}});
  assign ex_want = (ex_state_reg == EX_READ) && ex_landed && !ex_out_valid_reg;
  assign ex_read = ex_want && !ld_read;
  assign ex_last = (ex_x_reg == home_hi_x) && (ex_y_reg == home_hi_y) && (ex_z_reg == home_hi_z);
  assign ex_next_row = ex_row_base_reg + {{(CELL_IDX_W - GRID_DIM_W) {1'b0}}, grid_nx};
  assign ex_next_plane = ex_plane_base_reg + grid_nxny[CELL_IDX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ex_state_reg     <= EX_IDLE;
      ex_out_valid_reg <= 1'b0;
    end else begin
      if (excl_ready) begin
        ex_out_valid_reg <= 1'b0;
      end
      case (ex_state_reg)
        EX_IDLE: begin
          ex_state_reg <= home_empty ? EX_DONE : EX_READ;
        end
        EX_READ: begin
          if (failed_reg) begin
            ex_state_reg <= EX_DONE;
          end else if (ex_read) begin
            ex_state_reg <= EX_DATA;
          end
        end
        EX_DATA: begin
          if (entry_count != 0) begin
            ex_out_valid_reg <= 1'b1;
          end
          ex_state_reg <= ex_last ? EX_DONE : EX_READ;
        end
        default: begin
          ex_state_reg <= ex_state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ex_state_reg == EX_IDLE) begin
      ex_x_reg          <= home_lo_x;
      ex_y_reg          <= home_lo_y;
      ex_z_reg          <= home_lo_z;
      ex_index_reg      <= home_base;
      ex_row_base_reg   <= home_base;
      ex_plane_base_reg <= home_base;
    end else if (ex_state_reg == EX_DATA) begin
      ex_first_reg <= entry_first;
      ex_count_reg <= entry_count;
      if (ex_x_reg != home_hi_x) begin
        ex_x_reg     <= ex_x_reg + 1'b1;
        ex_index_reg <= ex_index_reg + 1'b1;
      end else if (ex_y_reg != home_hi_y) begin
        ex_x_reg        <= home_lo_x;
        ex_y_reg        <= ex_y_reg + 1'b1;
        ex_index_reg    <= ex_next_row;
        ex_row_base_reg <= ex_next_row;
      end else begin
        ex_x_reg          <= home_lo_x;
        ex_y_reg          <= home_lo_y;
        ex_z_reg          <= ex_z_reg + 1'b1;
        ex_index_reg      <= ex_next_plane;
        ex_row_base_reg   <= ex_next_plane;
        ex_plane_base_reg <= ex_next_plane;
      end
    end
  end

  // ==========================================================================
  // Loader: cell sequence
  // ==========================================================================

  // Own cell first, then dx = 1..R of the own row, then the rows with
  // dz = 0, dy = 1..R and dz = 1..R, dy = -R..R, each dx = -R..R. A marker
  // slot closes every row, so the merge stage writes one range per cycle.
  assign reach_pos = {{(OFF_W - REACH_W) {1'b0}}, reach};
  assign reach_neg = -reach_pos;
  assign gen_emit  = (ld_state_reg == LD_ROWS);
  assign gen_own   = (ld_state_reg == LD_WAIT_BUF) && !ready_reg[ld_buf_reg];
  assign gen_last  = gen_marker_reg && (gen_dy_reg == reach_pos) && (gen_dz_reg == reach_pos);
  assign home_last = (ld_x_reg == home_hi_x) && (ld_y_reg == home_hi_y) && (ld_z_reg == home_hi_z);
  assign pipe_busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg;
  assign own_empty = s4_valid_reg && s4_own_reg && (s4_count_reg == 0);
  assign ld_finish = (ld_state_reg == LD_FLUSH) && !pipe_busy;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ld_state_reg    <= LD_IDLE;
      ld_buf_reg      <= 1'b0;
      loader_done_reg <= 1'b0;
    end else begin
      case (ld_state_reg)
        LD_IDLE: begin
          if (table_ok_reg) begin
            if (home_empty) begin
              ld_state_reg    <= LD_DONE;
              loader_done_reg <= 1'b1;
            end else begin
              ld_state_reg <= LD_WAIT_BUF;
            end
          end
        end
        LD_WAIT_BUF: begin
          if (gen_own) begin
            ld_state_reg <= LD_OWN_WAIT;
          end
        end
        LD_OWN_WAIT: begin
          if (s4_valid_reg && s4_own_reg) begin
            if (s4_count_reg != 0) begin
              ld_state_reg <= LD_ROWS;
            end else if (home_last) begin
              ld_state_reg    <= LD_DONE;
              loader_done_reg <= 1'b1;
            end else begin
              ld_state_reg <= LD_WAIT_BUF;
            end
          end
        end
        LD_ROWS: begin
          if (gen_last) begin
            ld_state_reg <= LD_FLUSH;
          end
        end
        LD_FLUSH: begin
          if (!pipe_busy) begin
            ld_buf_reg <= !ld_buf_reg;
            if (home_last) begin
              ld_state_reg    <= LD_DONE;
              loader_done_reg <= 1'b1;
            end else begin
              ld_state_reg <= LD_WAIT_BUF;
            end
          end
        end
        default: begin
          ld_state_reg <= ld_state_reg;
        end
      endcase
    end
  end

  // Home cell, moved on after each cell's table or after an empty cell
  always @(posedge clk) begin
    if (ld_state_reg == LD_IDLE) begin
      ld_x_reg <= home_lo_x;
      ld_y_reg <= home_lo_y;
      ld_z_reg <= home_lo_z;
    end else if (ld_finish || (ld_state_reg == LD_OWN_WAIT && own_empty)) begin
      if (ld_x_reg != home_hi_x) begin
        ld_x_reg <= ld_x_reg + 1'b1;
      end else if (ld_y_reg != home_hi_y) begin
        ld_x_reg <= home_lo_x;
        ld_y_reg <= ld_y_reg + 1'b1;
      end else begin
        ld_x_reg <= home_lo_x;
        ld_y_reg <= home_lo_y;
        ld_z_reg <= ld_z_reg + 1'b1;
      end
    end
  end

  // Offsets of the slot in the generator. The own slot is sent alone and the
  // rows follow once it is known to hold atoms. It is then the first cell of
  // row 0, so row 0 goes on from dx = 1.
  always @(posedge clk) begin
    if (ld_state_reg == LD_OWN_WAIT) begin
      gen_dx_reg <= {{(OFF_W - 1) {1'b0}}, 1'b1};
    end else if (gen_own) begin
      gen_dx_reg     <= {OFF_W{1'b0}};
      gen_dy_reg     <= {OFF_W{1'b0}};
      gen_dz_reg     <= {OFF_W{1'b0}};
      gen_marker_reg <= 1'b0;
    end else if (gen_emit) begin
      if (!gen_marker_reg) begin
        if (gen_dx_reg == reach_pos) begin
          gen_marker_reg <= 1'b1;
        end else begin
          gen_dx_reg <= gen_dx_reg + 1'b1;
        end
      end else begin
        gen_marker_reg <= 1'b0;
        gen_dx_reg     <= reach_neg;
        if (gen_dz_reg == 0 && gen_dy_reg != reach_pos) begin
          gen_dy_reg <= gen_dy_reg + 1'b1;
        end else if (gen_dz_reg == 0) begin
          gen_dz_reg <= {{(OFF_W - 1) {1'b0}}, 1'b1};
          gen_dy_reg <= reach_neg;
        end else if (gen_dy_reg != reach_pos) begin
          gen_dy_reg <= gen_dy_reg + 1'b1;
        end else begin
          gen_dz_reg <= gen_dz_reg + 1'b1;
          gen_dy_reg <= reach_neg;
        end
      end
    end
  end

  // ==========================================================================
  // Loader: wrap, index and read
  // ==========================================================================

  // A periodic axis needs n >= 2R + 1, so one add of n brings a neighbor back
  // into the grid.
  assign x_sum = {2'b00, ld_x_reg} + {{(COORD_W - OFF_W) {gen_dx_reg[OFF_W-1]}}, gen_dx_reg};
  assign y_sum = {2'b00, ld_y_reg} + {{(COORD_W - OFF_W) {gen_dy_reg[OFF_W-1]}}, gen_dy_reg};
  assign z_sum = {2'b00, ld_z_reg} + {{(COORD_W - OFF_W) {gen_dz_reg[OFF_W-1]}}, gen_dz_reg};

  function [GRID_AXIS_W:0] wrap_axis;
    input [COORD_W-1:0] coord;
    input [GRID_DIM_W-1:0] size;
    input periodic_axis;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [COORD_W-1:0] moved;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (coord[COORD_W-1]) begin
        moved     = coord + {1'b0, size};
        wrap_axis = {periodic_axis, moved[GRID_AXIS_W-1:0]};
      end else if (coord >= {1'b0, size}) begin
        moved     = coord - {1'b0, size};
        wrap_axis = {periodic_axis, moved[GRID_AXIS_W-1:0]};
      end else begin
        wrap_axis = {1'b1, coord[GRID_AXIS_W-1:0]};
      end
    end
  endfunction

  assign {x_exists, x_wrap} = wrap_axis(x_sum, grid_nx, periodic[0]);
  assign {y_exists, y_wrap} = wrap_axis(y_sum, grid_ny, periodic[1]);
  assign {z_exists, z_wrap} = wrap_axis(z_sum, grid_nz, periodic[2]);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= gen_own || gen_emit;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_marker_reg <= gen_emit && gen_marker_reg;
    s1_own_reg    <= gen_own;
    s1_exists_reg <= gen_own || (x_exists && y_exists && z_exists);
    s1_x_reg      <= gen_own ? ld_x_reg : x_wrap;
    s1_y_reg      <= gen_own ? ld_y_reg : y_wrap;
    s1_z_reg      <= gen_own ? ld_z_reg : z_wrap;

    s2_marker_reg <= s1_marker_reg;
    s2_own_reg    <= s1_own_reg;
    s2_exists_reg <= s1_exists_reg;
    s2_x_reg      <= s1_x_reg;
    s2_py_reg     <= s1_y_reg * grid_nx;
    s2_pz_reg     <= s1_z_reg * grid_nxny[CELL_IDX_W-1:0];

    s3_marker_reg <= s2_marker_reg;
    s3_own_reg    <= s2_own_reg;
    s3_exists_reg <= s2_exists_reg;

    s4_marker_reg <= s3_marker_reg;
    s4_own_reg    <= s3_own_reg;
    s4_exists_reg <= s3_exists_reg;
    s4_first_reg  <= entry_first;
    s4_count_reg  <= entry_count;
  end

  assign s2_index = {{(CELL_IDX_W - GRID_AXIS_W) {1'b0}}, s2_x_reg} + s2_py_reg + s2_pz_reg;
  assign ld_read = s2_valid_reg && !s2_marker_reg && s2_exists_reg;

  // ==========================================================================
  // Loader: merge into ranges
  // ==========================================================================

  // A non-empty cell joins the open range when its first atom is the range's
  // end. The table check bounds first + count by the atom count.
  assign s4_cell = s4_valid_reg && !s4_marker_reg && s4_exists_reg && (s4_count_reg != 0);
  assign s4_end = s4_first_reg[ATOM_CNT_W-1:0] + s4_count_reg[ATOM_CNT_W-1:0];
  assign s4_joins    = cur_valid_reg && (s4_first_reg == {{(CELL_FIELD_W - ATOM_CNT_W) {1'b0}}, cur_end_reg});
  assign range_wr_en = cur_valid_reg &&
      ((s4_valid_reg && s4_marker_reg) || (s4_cell && !s4_own_reg && !s4_joins));
  assign cur_len = cur_end_reg - {1'b0, cur_start_reg};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid_reg <= 1'b0;
      range_n_reg   <= {RANGE_IDX_W{1'b0}};
    end else begin
      if (s4_valid_reg && s4_marker_reg) begin
        cur_valid_reg <= 1'b0;
      end else if (s4_cell) begin
        cur_valid_reg <= 1'b1;
      end
      if (s4_cell && s4_own_reg) begin
        range_n_reg <= {RANGE_IDX_W{1'b0}};
      end else if (range_wr_en) begin
        range_n_reg <= range_n_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s4_cell) begin
      if (s4_own_reg || !s4_joins) begin
        cur_start_reg <= s4_first_reg[ATOM_W-1:0];
      end
      cur_end_reg <= s4_end;
    end
    if (s4_cell && s4_own_reg) begin
      own_first_reg <= s4_first_reg[ATOM_W-1:0];
      own_count_reg <= s4_count_reg[ATOM_CNT_W-1:0];
    end
  end

  vmd_ram_1r1w #(
      .DEPTH (RANGE_DEPTH),
      .WIDTH (RANGE_W),
      .ADDR_W(RANGE_ADDR_W)
  ) u_range_ram (
      .clk    (clk),
      .rd_en  (range_rd_en),
      .rd_addr(range_rd_addr),
      .rd_data(range_rd_data),
      .wr_en  (range_wr_en),
      .wr_addr({ld_buf_reg, range_n_reg}),
      .wr_data({cur_len, cur_start_reg})
  );

  // ==========================================================================
  // Table handover
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ready_reg <= 2'b00;
    end else begin
      ready_reg <= ready_reg & ~range_release;
      if (ld_finish) begin
        ready_reg[ld_buf_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_finish) begin
      meta_first_reg[ld_buf_reg] <= own_first_reg;
      meta_count_reg[ld_buf_reg] <= own_count_reg;
      meta_total_reg[ld_buf_reg] <= range_n_reg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign table_ok    = table_ok_reg;
  assign table_fail  = table_fail_reg;
  assign table_cause = table_cause_reg;

  assign excl_valid  = ex_out_valid_reg;
  assign excl_first  = ex_first_reg;
  assign excl_count  = ex_count_reg;

  assign range_ready = ready_reg;
  assign range_first = {meta_first_reg[1], meta_first_reg[0]};
  assign range_count = {meta_count_reg[1], meta_count_reg[0]};
  assign range_total = {meta_total_reg[1], meta_total_reg[0]};
  assign loader_done = loader_done_reg;

endmodule
