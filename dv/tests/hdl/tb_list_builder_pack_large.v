// ============================================================================
// tb_list_builder_pack_large.v : list packer test top with 32 banks
// ============================================================================

module tb_list_builder_pack_large (
    clk,
    rst_n,
    start,
    start_list_addr,
    start_capacity,
    start_excl,
    atom_count,
    drain,
    row_valid,
    row_ready,
    row_data,
    row_err,
    in_valid,
    in_pass,
    in_tag,
    credit_return,
    bwr_req_valid,
    bwr_req_ready,
    bwr_req_addr,
    bwr_req_beats,
    bwr_data_valid,
    bwr_data_ready,
    bwr_data,
    bwr_strb,
    wr_idle,
    walk_err_valid,
    walk_err_cause,
    done,
    err_valid,
    err_cause,
    nlists,
    npairs,
    pack_idle
);

  `include "vmd_defs.vh"

  localparam NUM_BANKS = 32;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [ADDR_W-1:0] start_list_addr;
  input wire [31:0] start_capacity;
  input wire start_excl;
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire drain;
  input wire row_valid;
  output wire row_ready;
  input wire [BEAT_W-1:0] row_data;
  input wire row_err;
  input wire in_valid;
  input wire [NUM_BANKS-1:0] in_pass;
  input wire [LB_TAG_W-1:0] in_tag;
  output wire credit_return;
  output wire bwr_req_valid;
  input wire bwr_req_ready;
  output wire [ADDR_W-1:0] bwr_req_addr;
  output wire [JOB_BEATS_W-1:0] bwr_req_beats;
  output wire bwr_data_valid;
  input wire bwr_data_ready;
  output wire [BEAT_W-1:0] bwr_data;
  output wire [STRB_W-1:0] bwr_strb;
  input wire wr_idle;
  input wire walk_err_valid;
  input wire [CAUSE_W-1:0] walk_err_cause;
  output wire done;
  output wire err_valid;
  output wire [CAUSE_W-1:0] err_cause;
  output wire [31:0] nlists;
  output wire [31:0] npairs;
  output wire pack_idle;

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
      .in_valid       (in_valid),
      .in_pass        (in_pass),
      .in_tag         (in_tag),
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
      .walk_err_valid (walk_err_valid),
      .walk_err_cause (walk_err_cause),
      .done           (done),
      .err_valid      (err_valid),
      .err_cause      (err_cause),
      .nlists         (nlists),
      .npairs         (npairs),
      .pack_idle      (pack_idle)
  );

endmodule
