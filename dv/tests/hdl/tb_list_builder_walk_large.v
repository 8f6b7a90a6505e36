// ============================================================================
// tb_list_builder_walk_large.v : list builder walker test top with 32 banks
// ============================================================================

module tb_list_builder_walk_large (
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

  `include "vmd_defs.vh"

  localparam NUM_BANKS = 32;
  localparam MAX_ATOMS = 16384;
  localparam BANK_IDX_W = 5;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [ADDR_W-1:0] start_cell_addr;
  input wire [ADDR_W-1:0] start_excl_addr;
  input wire start_excl;
  input wire [31:0] grid_size;
  input wire [31:0] grid_ctrl;
  input wire [31:0] home_lo;
  input wire [31:0] home_hi;
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire drain;
  output wire brd_req_valid;
  input wire brd_req_ready;
  output wire [ADDR_W-1:0] brd_req_addr;
  output wire [JOB_BEATS_W-1:0] brd_req_beats;
  input wire brd_valid;
  output wire brd_ready;
  input wire [BEAT_W-1:0] brd_data;
  input wire brd_err;
  output wire row_valid;
  input wire row_ready;
  output wire [BEAT_W-1:0] row_data;
  output wire row_err;
  output wire [NUM_BANKS-1:0] bld_rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;
  output wire ck_valid;
  output wire [NUM_BANKS-1:0] ck_lane_valid;
  output wire ck_ipos_load;
  output wire [BANK_IDX_W-1:0] ck_ipos_bank;
  output wire ck_i_first;
  output wire [LB_TAG_W-1:0] ck_tag;
  input wire credit_return;
  output wire walk_err_valid;
  output wire [CAUSE_W-1:0] walk_err_cause;
  output wire walk_idle;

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

endmodule
