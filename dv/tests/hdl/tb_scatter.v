// ============================================================================
// tb_scatter.v : scatter unit test top
// ============================================================================

module tb_scatter (
    clk,
    rst_n,
    j_valid,
    j_con,
    itot_valid,
    itot_ready,
    itot_con,
    credit_return,
    sweep_start,
    sweep_busy,
    store_start,
    store_count,
    store_clear,
    store_busy,
    trailer,
    sdata_valid,
    sdata_ready,
    sdata_data,
    sdata_strb,
    scatter_idle
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PIPES-1:0] j_valid;
  input wire [NUM_PIPES*CON_W-1:0] j_con;
  input wire [NUM_PIPES-1:0] itot_valid;
  output wire [NUM_PIPES-1:0] itot_ready;
  input wire [NUM_PIPES*CON_W-1:0] itot_con;
  output wire [NUM_BANKS-1:0] credit_return;
  input wire sweep_start;
  output wire sweep_busy;
  input wire store_start;
  input wire [ATOM_CNT_W-1:0] store_count;
  input wire store_clear;
  output wire store_busy;
  input wire [TRAILER_W-1:0] trailer;
  output wire sdata_valid;
  input wire sdata_ready;
  output wire [BEAT_W-1:0] sdata_data;
  output wire [STRB_W-1:0] sdata_strb;
  output wire scatter_idle;

  vmd_scatter #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_scatter (
      .clk          (clk),
      .rst_n        (rst_n),
      .j_valid      (j_valid),
      .j_con        (j_con),
      .itot_valid   (itot_valid),
      .itot_ready   (itot_ready),
      .itot_con     (itot_con),
      .credit_return(credit_return),
      .imp_valid    (1'b0),
      .imp_ready    (),
      .imp_con      ({CON_W{1'b0}}),
      .sweep_start  (sweep_start),
      .sweep_busy   (sweep_busy),
      .store_start  (store_start),
      .store_first  ({ATOM_W{1'b0}}),
      .store_count  (store_count),
      .store_clear  (store_clear),
      .store_trailer(1'b1),
      .store_busy   (store_busy),
      .trailer      (trailer),
      .sdata_valid  (sdata_valid),
      .sdata_ready  (sdata_ready),
      .sdata_data   (sdata_data),
      .sdata_strb   (sdata_strb),
      .scatter_idle (scatter_idle)
  );

endmodule
