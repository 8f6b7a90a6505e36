// ============================================================================
// tb_list_builder_filter_large.v : filter test top at the large build size
// ============================================================================

module tb_list_builder_filter_large (
    clk,
    rst_n,
    start,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    list_cutoff2,
    in_valid,
    in_lane_valid,
    in_ipos_load,
    in_ipos_bank,
    in_i_first,
    in_tag,
    bank_pos,
    out_valid,
    out_pass,
    out_tag
);

  `include "vmd_defs.vh"

  localparam NUM_BANKS = 32;
  localparam BANK_IDX_W = $clog2(NUM_BANKS);

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [POS_W-1:0] box_x;
  input wire [POS_W-1:0] box_y;
  input wire [POS_W-1:0] box_z;
  input wire [POS_W-1:0] box_bx;
  input wire [POS_W-1:0] box_cx;
  input wire [POS_W-1:0] box_cy;
  input wire [R2_W-1:0] list_cutoff2;
  input wire in_valid;
  input wire [NUM_BANKS-1:0] in_lane_valid;
  input wire in_ipos_load;
  input wire [BANK_IDX_W-1:0] in_ipos_bank;
  input wire in_i_first;
  input wire [LB_TAG_W-1:0] in_tag;
  input wire [NUM_BANKS*3*POS_W-1:0] bank_pos;
  output wire out_valid;
  output wire [NUM_BANKS-1:0] out_pass;
  output wire [LB_TAG_W-1:0] out_tag;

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
      .in_valid     (in_valid),
      .in_lane_valid(in_lane_valid),
      .in_ipos_load (in_ipos_load),
      .in_ipos_bank (in_ipos_bank),
      .in_i_first   (in_i_first),
      .in_tag       (in_tag),
      .bank_pos     (bank_pos),
      .out_valid    (out_valid),
      .out_pass     (out_pass),
      .out_tag      (out_tag)
  );

endmodule
