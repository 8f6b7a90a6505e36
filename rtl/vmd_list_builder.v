// ============================================================================
// vmd_list_builder.v : neighbor-list builder, walker, filter and packer
// ============================================================================

module vmd_list_builder (
    clk,
    rst_n,
    start,
    start_list_addr,
    start_capacity,
    start_cell_addr,
    start_excl_addr,
    start_excl,
    grid_size,
    grid_ctrl,
    home_lo,
    home_hi,
    list_cutoff2,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    atom_count,
    drain,
    done,
    err_valid,
    err_cause,
    nlists,
    npairs,
    idle,
    brd_req_valid,
    brd_req_ready,
    brd_req_addr,
    brd_req_beats,
    brd_valid,
    brd_ready,
    brd_data,
    brd_err,
    bwr_req_valid,
    bwr_req_ready,
    bwr_req_addr,
    bwr_req_beats,
    bwr_data_valid,
    bwr_data_ready,
    bwr_data,
    bwr_strb,
    wr_idle,
    bld_rd_valid,
    bld_rd_row,
    bank_pos
);

  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam FLIGHT_W = $clog2(LB_CREDITS + 1);

  input wire clk;
  input wire rst_n;

  // Job, sampled at start
  input wire start;
  input wire [ADDR_W-1:0] start_list_addr;
  input wire [DESC_COUNT_W-1:0] start_capacity;
  input wire [ADDR_W-1:0] start_cell_addr;
  input wire [ADDR_W-1:0] start_excl_addr;
  input wire start_excl;

  // Register values
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  input wire [R2_W-1:0] list_cutoff2;
  input wire [POS_W-1:0] box_x;
  input wire [POS_W-1:0] box_y;
  input wire [POS_W-1:0] box_z;
  input wire [POS_W-1:0] box_bx;
  input wire [POS_W-1:0] box_cx;
  input wire [POS_W-1:0] box_cy;
  input wire [ATOM_CNT_W-1:0] atom_count;

  // Control and results
  input wire drain;
  output wire done;
  output wire err_valid;
  output wire [CAUSE_W-1:0] err_cause;
  output wire [31:0] nlists;
  output wire [31:0] npairs;
  output wire idle;

  // DMA read client
  output wire brd_req_valid;
  input wire brd_req_ready;
  output wire [ADDR_W-1:0] brd_req_addr;
  output wire [JOB_BEATS_W-1:0] brd_req_beats;
  input wire brd_valid;
  output wire brd_ready;
  input wire [BEAT_W-1:0] brd_data;
  input wire brd_err;

  // DMA write client
  output wire bwr_req_valid;
  input wire bwr_req_ready;
  output wire [ADDR_W-1:0] bwr_req_addr;
  output wire [JOB_BEATS_W-1:0] bwr_req_beats;
  output wire bwr_data_valid;
  input wire bwr_data_ready;
  output wire [BEAT_W-1:0] bwr_data;
  output wire [STRB_W-1:0] bwr_strb;
  input wire wr_idle;

  // Atom store reads and bank positions
  output wire [NUM_BANKS-1:0] bld_rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;
  input wire [NUM_BANKS*3*POS_W-1:0] bank_pos;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Exclusion rows, walker to packer
  wire                  row_valid;
  wire                  row_ready;
  wire [    BEAT_W-1:0] row_data;
  wire                  row_err;

  // Chunks, walker to filter
  wire                  ck_valid;
  wire [ NUM_BANKS-1:0] ck_lane_valid;
  wire                  ck_ipos_load;
  wire [BANK_IDX_W-1:0] ck_ipos_bank;
  wire                  ck_i_first;
  wire [  LB_TAG_W-1:0] ck_tag;

  // Filter results, filter to packer
  wire                  filt_valid;
  wire [ NUM_BANKS-1:0] filt_pass;
  wire [  LB_TAG_W-1:0] filt_tag;

  // Credits, cell table errors and status
  wire                  credit_return;
  wire                  walk_err_valid;
  wire [   CAUSE_W-1:0] walk_err_cause;
  wire                  walk_idle;
  wire                  pack_idle;

  reg  [  FLIGHT_W-1:0] filter_chunks_reg;

  // ==========================================================================
  // Walker
  // ==========================================================================

  vmd_list_builder_walk #(
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_cell_addr(start_cell_addr),
      .start_excl_addr(start_excl_addr),
      .start_excl     (start_excl),
      .grid_size      (grid_size),
      .grid_ctrl      (grid_ctrl),
      .home_lo        (home_lo),
      .home_hi        (home_hi),
      .atom_count     (atom_count),
      .drain          (drain),
      .brd_req_valid  (brd_req_valid),
      .brd_req_ready  (brd_req_ready),
      .brd_req_addr   (brd_req_addr),
      .brd_req_beats  (brd_req_beats),
      .brd_valid      (brd_valid),
      .brd_ready      (brd_ready),
      .brd_data       (brd_data),
      .brd_err        (brd_err),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_data       (row_data),
      .row_err        (row_err),
      .bld_rd_valid   (bld_rd_valid),
      .bld_rd_row     (bld_rd_row),
      .ck_valid       (ck_valid),
      .ck_lane_valid  (ck_lane_valid),
      .ck_ipos_load   (ck_ipos_load),
      .ck_ipos_bank   (ck_ipos_bank),
      .ck_i_first     (ck_i_first),
      .ck_tag         (ck_tag),
      .credit_return  (credit_return),
      .walk_err_valid (walk_err_valid),
      .walk_err_cause (walk_err_cause),
      .walk_idle      (walk_idle)
  );

  // ==========================================================================
  // Filter lanes
  // ==========================================================================

  vmd_list_builder_filter #(
      .NUM_BANKS(NUM_BANKS)
  ) u_filter (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .box_x        (box_x),
      .box_y        (box_y),
      .box_z        (box_z),
      .box_bx       (box_bx),
      .box_cx       (box_cx),
      .box_cy       (box_cy),
      .list_cutoff2 (list_cutoff2),
      .in_valid     (ck_valid),
      .in_lane_valid(ck_lane_valid),
      .in_ipos_load (ck_ipos_load),
      .in_ipos_bank (ck_ipos_bank),
      .in_i_first   (ck_i_first),
      .in_tag       (ck_tag),
      .bank_pos     (bank_pos),
      .out_valid    (filt_valid),
      .out_pass     (filt_pass),
      .out_tag      (filt_tag)
  );

  // The filter has no drain and a fixed latency, so the chunks inside it are
  // counted to keep the builder busy until a drained walk has left it.
  always @(posedge clk) begin
    if (!rst_n) begin
      filter_chunks_reg <= {FLIGHT_W{1'b0}};
    end else if (ck_valid && !filt_valid) begin
      filter_chunks_reg <= filter_chunks_reg + 1'b1;
    end else if (!ck_valid && filt_valid) begin
      filter_chunks_reg <= filter_chunks_reg - 1'b1;
    end
  end

  // ==========================================================================
  // Packer
  // ==========================================================================

  vmd_list_builder_pack #(
      .NUM_BANKS(NUM_BANKS)
  ) u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_list_addr(start_list_addr),
      .start_capacity (start_capacity),
      .start_excl     (start_excl),
      .atom_count     (atom_count),
      .drain          (drain),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_data       (row_data),
      .row_err        (row_err),
      .in_valid       (filt_valid),
      .in_pass        (filt_pass),
      .in_tag         (filt_tag),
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
      .walk_err_valid (walk_err_valid),
      .walk_err_cause (walk_err_cause)
  );

  assign idle = walk_idle && pack_idle && (filter_chunks_reg == {FLIGHT_W{1'b0}});

endmodule
