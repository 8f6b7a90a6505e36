// ============================================================================
// tb_force_pipe.v : force pipeline test top
// ============================================================================

module tb_force_pipe (
    clk,
    rst_n,
    issue_valid,
    issue_meta,
    atom_rec,
    run_set0,
    run_set1,
    table_wr_valid,
    table_wr_slot,
    table_wr_seg,
    table_wr_data,
    type_wr_valid,
    type_wr_index,
    type_wr_data,
    j_valid,
    j_con,
    itot_valid,
    itot_ready,
    itot_con,
    part_energy,
    part_virial,
    part_clear,
    flag_clamp,
    flag_sat,
    group_sel,
    group_rd_clear,
    group_clear,
    group_value
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire issue_valid;
  input wire [META_W-1:0] issue_meta;
  input wire [REC_W-1:0] atom_rec;
  input wire [RUN_SET_W-1:0] run_set0;
  input wire [RUN_SET_W-1:0] run_set1;
  input wire table_wr_valid;
  input wire [SLOT_W-1:0] table_wr_slot;
  input wire [SEG_IDX_W-1:0] table_wr_seg;
  input wire [SEG_W-1:0] table_wr_data;
  input wire type_wr_valid;
  input wire [TYPE_IDX_W-1:0] type_wr_index;
  input wire [TYPE_ENTRY_W-1:0] type_wr_data;
  output wire j_valid;
  output wire [CON_W-1:0] j_con;
  output wire itot_valid;
  input wire itot_ready;
  output wire [CON_W-1:0] itot_con;
  output wire [ENERGY_W-1:0] part_energy;
  output wire [VIRIAL_N*ENERGY_W-1:0] part_virial;
  input wire part_clear;
  output wire flag_clamp;
  output wire flag_sat;
  input wire [GROUP_SUM_W-1:0] group_sel;
  input wire group_rd_clear;
  input wire group_clear;
  output wire [ENERGY_W-1:0] group_value;

  vmd_force_pipe u_force_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid   (issue_valid),
      .issue_meta    (issue_meta),
      .atom_rec      (atom_rec),
      .run_set0      (run_set0),
      .run_set1      (run_set1),
      .table_wr_valid(table_wr_valid),
      .table_wr_slot (table_wr_slot),
      .table_wr_seg  (table_wr_seg),
      .table_wr_data (table_wr_data),
      .type_wr_valid (type_wr_valid),
      .type_wr_index (type_wr_index),
      .type_wr_data  (type_wr_data),
      .j_valid       (j_valid),
      .j_con         (j_con),
      .itot_valid    (itot_valid),
      .itot_ready    (itot_ready),
      .itot_con      (itot_con),
      .part_energy   (part_energy),
      .part_virial   (part_virial),
      .part_clear    (part_clear),
      .flag_clamp    (flag_clamp),
      .flag_sat      (flag_sat),
      .group_sel     (group_sel),
      .group_rd_clear(group_rd_clear),
      .group_clear   (group_clear),
      .group_value   (group_value)
  );

endmodule
