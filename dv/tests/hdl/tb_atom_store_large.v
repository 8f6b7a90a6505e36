// ============================================================================
// tb_atom_store_large.v : atom store test top at the large build size
// ============================================================================

module tb_atom_store_large (
    clk,
    rst_n,
    atom_wr_valid,
    atom_wr_index,
    atom_wr_mask,
    atom_wr_data,
    gather_valid,
    gather_row,
    gather_pipe,
    pipe_rec,
    bld_rd_valid,
    bld_rd_row,
    bank_pos,
    spr_rd_valid,
    spr_rd_row,
    bank_rec
);

  `include "vmd_defs.vh"

  localparam NUM_PIPES = 16;
  localparam NUM_BANKS = 32;
  localparam PIPE_IDX_W = $clog2(NUM_PIPES);

  input wire clk;
  input wire rst_n;
  input wire atom_wr_valid;
  input wire [ATOM_W-1:0] atom_wr_index;
  input wire [RECS_PER_BEAT-1:0] atom_wr_mask;
  input wire [BEAT_W-1:0] atom_wr_data;
  input wire [NUM_BANKS-1:0] gather_valid;
  input wire [NUM_BANKS*ROW_W-1:0] gather_row;
  input wire [NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe;
  output wire [NUM_PIPES*REC_W-1:0] pipe_rec;
  input wire [NUM_BANKS-1:0] bld_rd_valid;
  input wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;
  output wire [NUM_BANKS*3*POS_W-1:0] bank_pos;
  input wire [NUM_BANKS-1:0] spr_rd_valid;
  input wire [NUM_BANKS*ROW_W-1:0] spr_rd_row;
  output wire [NUM_BANKS*REC_W-1:0] bank_rec;

  vmd_atom_store #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_atom_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .atom_wr_valid(atom_wr_valid),
      .atom_wr_index(atom_wr_index),
      .atom_wr_mask (atom_wr_mask),
      .atom_wr_data (atom_wr_data),
      .gather_valid (gather_valid),
      .gather_row   (gather_row),
      .gather_pipe  (gather_pipe),
      .pipe_rec     (pipe_rec),
      .bld_rd_valid (bld_rd_valid),
      .bld_rd_row   (bld_rd_row),
      .bank_pos     (bank_pos),
      .spr_rd_valid (spr_rd_valid),
      .spr_rd_row   (spr_rd_row),
      .bank_rec     (bank_rec)
  );

endmodule
