// ============================================================================
// vmd_jfifo.v : j FIFO of one pipeline in flop columns
// ============================================================================

module vmd_jfifo (
    clk,
    rst_n,
    clear,
    wr_offer,
    wr_valid,
    wr_count,
    wr_data,
    tail_col,
    pop,
    count,
    head
);

  `include "vmd_defs.vh"

  localparam COLS = JFIFO_WR_MAX;
  localparam ROWS = JFIFO_DEPTH / JFIFO_WR_MAX;
  localparam COL_W = $clog2(COLS);
  localparam ROW_IDX_W = $clog2(ROWS);
  localparam PTR_W = COL_W + ROW_IDX_W;
  localparam WR_CNT_W = $clog2(JFIFO_WR_MAX + 1);

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Write side, entry for column c at c*ENT_W. The data is offered before
  // its checks end, and a write that is not taken only ever lands past the
  // entries held.
  input wire wr_offer;
  input wire wr_valid;
  input wire [WR_CNT_W-1:0] wr_count;
  input wire [COLS*ENT_W-1:0] wr_data;
  output wire [COL_W-1:0] tail_col;

  // Read side
  input wire [POP_W-1:0] pop;
  output wire [JFIFO_CNT_W-1:0] count;
  output wire [WINDOW*ENT_W-1:0] head;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [JFIFO_CNT_W-1:0] count_reg;

  wire [COL_W-1:0] head_col = head_reg[COL_W-1:0];
  wire [ROW_IDX_W-1:0] head_row = head_reg[PTR_W-1:COL_W];
  wire [ROW_IDX_W-1:0] tail_row = tail_reg[PTR_W-1:COL_W];
  wire [JFIFO_CNT_W-1:0] write_step = {{(JFIFO_CNT_W - WR_CNT_W) {1'b0}}, wr_count};
  wire [JFIFO_CNT_W-1:0] pop_step = {{(JFIFO_CNT_W - POP_W) {1'b0}}, pop};

  // The pop arrives late from the scheduler and the write valid late from
  // the list checks, so both counts are formed and the write only selects.
  wire [JFIFO_CNT_W-1:0] count_popped = count_reg - pop_step;
  wire [JFIFO_CNT_W-1:0] count_written = count_popped + write_step;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {JFIFO_CNT_W{1'b0}};
    end else begin
      head_reg  <= head_reg + pop_step[PTR_W-1:0];
      count_reg <= wr_valid ? count_written : count_popped;
      if (wr_valid) begin
        tail_reg <= tail_reg + write_step[PTR_W-1:0];
      end
    end
  end

  assign tail_col = tail_reg[COL_W-1:0];
  assign count    = count_reg;

  // ==========================================================================
  // Columns
  // ==========================================================================
  // Entry k of the FIFO sits in column k mod COLS. A write of up to COLS
  // entries touches each column at most once, in the tail row or the row
  // after it, and each column reads the head row or the row after it, so
  // the columns read the COLS entries from the head. An entry written in this
  // cycle is taken from the write data.
  wire [COLS*ENT_W-1:0] col_data;

  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      localparam [COL_W-1:0] COL = c;

      reg [ENT_W-1:0] cell_reg[0:ROWS-1];
      wire [COL_W-1:0] offset = COL - tail_col;
      wire in_segment = {1'b0, offset} < wr_count;
      wire write = wr_valid && in_segment;
      // The last column is never behind a pointer, so its compares are constant
      /* verilator lint_off CMPCONST */
      wire [ROW_IDX_W-1:0] write_row = tail_row + {{(ROW_IDX_W - 1) {1'b0}}, COL < tail_col};
      wire [ROW_IDX_W-1:0] read_row = head_row + {{(ROW_IDX_W - 1) {1'b0}}, COL < head_col};
      /* verilator lint_on CMPCONST */

      always @(posedge clk) begin
        if (write) begin
          cell_reg[write_row] <= wr_data[c*ENT_W+:ENT_W];
        end
      end

      assign col_data[c*ENT_W+:ENT_W] = (wr_offer && in_segment && write_row == read_row) ?
          wr_data[c*ENT_W+:ENT_W] : cell_reg[read_row];
    end
  endgenerate

  // ==========================================================================
  // Head entries
  // ==========================================================================
  // The head is registered. It is chosen from the 2 x WINDOW entries from the
  // head as they stand at the end of the cycle, so that only the pop count
  // selects late.
  localparam AHEAD = 2 * WINDOW;

  reg     [ AHEAD*ENT_W-1:0] ahead;
  reg     [WINDOW*ENT_W-1:0] head_out_next;
  reg     [WINDOW*ENT_W-1:0] head_out_reg;
  reg     [       COL_W-1:0] pick;
  integer                    k;

  always @(*) begin
    for (k = 0; k < AHEAD; k = k + 1) begin
      pick                  = head_col + k[COL_W-1:0];
      ahead[k*ENT_W+:ENT_W] = col_data[pick*ENT_W+:ENT_W];
    end
  end

  // The pop arrives late, so it is the last select, one AND-OR over the
  // WINDOW + 1 possible starts
  always @(*) begin
    head_out_next = {(WINDOW * ENT_W) {1'b0}};
    for (k = 0; k <= WINDOW; k = k + 1) begin
      head_out_next = head_out_next |
          ({(WINDOW * ENT_W) {pop == k[POP_W-1:0]}} & ahead[k*ENT_W+:WINDOW*ENT_W]);
    end
  end

  always @(posedge clk) begin
    head_out_reg <= head_out_next;
  end

  assign head = head_out_reg;

endmodule
