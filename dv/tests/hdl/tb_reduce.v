// ============================================================================
// tb_reduce.v : reduction unit test top
// ============================================================================

module tb_reduce (
    clk,
    rst_n,
    part_energy,
    part_virial,
    part_clear,
    reduce_collect,
    reduce_clear,
    reduce_busy,
    trailer,
    energy_total,
    part_group,
    group_sel,
    group_rd_clear,
    group_clear,
    groups_start,
    groups_clear,
    groups_abort,
    groups_busy,
    gdata_valid,
    gdata_ready,
    gdata_data
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PIPES*ENERGY_W-1:0] part_energy;
  input wire [NUM_PIPES*VIRIAL_N*ENERGY_W-1:0] part_virial;
  output wire part_clear;
  input wire reduce_collect;
  input wire reduce_clear;
  output wire reduce_busy;
  output wire [TRAILER_W-1:0] trailer;
  output wire [ENERGY_W-1:0] energy_total;
  input wire [NUM_PIPES*ENERGY_W-1:0] part_group;
  output wire [GROUP_SUM_W-1:0] group_sel;
  output wire [NUM_PIPES-1:0] group_rd_clear;
  output wire group_clear;
  input wire groups_start;
  input wire groups_clear;
  input wire groups_abort;
  output wire groups_busy;
  output wire gdata_valid;
  input wire gdata_ready;
  output wire [BEAT_W-1:0] gdata_data;

  vmd_reduce #(
      .NUM_PIPES(NUM_PIPES)
  ) u_reduce (
      .clk           (clk),
      .rst_n         (rst_n),
      .part_energy   (part_energy),
      .part_virial   (part_virial),
      .part_clear    (part_clear),
      .reduce_collect(reduce_collect),
      .reduce_clear  (reduce_clear),
      .reduce_busy   (reduce_busy),
      .trailer       (trailer),
      .energy_total  (energy_total),
      .part_group    (part_group),
      .group_sel     (group_sel),
      .group_rd_clear(group_rd_clear),
      .group_clear   (group_clear),
      .groups_start  (groups_start),
      .groups_clear  (groups_clear),
      .groups_abort  (groups_abort),
      .groups_busy   (groups_busy),
      .gdata_valid   (gdata_valid),
      .gdata_ready   (gdata_ready),
      .gdata_data    (gdata_data)
  );

endmodule
