// ============================================================================
// vmd_force_pipe_chk.sv : latency, i-total and load rules of a pipeline
// ============================================================================

module vmd_force_pipe_chk #(
    parameter LAT = 44
) (
    clk,
    rst_n,
    issue_valid,
    issue_meta,
    table_wr_valid,
    type_wr_valid,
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
    itot_push,
    itot_fifo_ready,
    itot_count
);

  `include "vmd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic issue_valid;
  input logic [META_W-1:0] issue_meta;
  input logic table_wr_valid;
  input logic type_wr_valid;
  input logic j_valid;
  input logic [CON_W-1:0] j_con;
  input logic itot_valid;
  input logic itot_ready;
  input logic [CON_W-1:0] itot_con;
  input logic [ENERGY_W-1:0] part_energy;
  input logic [VIRIAL_N*ENERGY_W-1:0] part_virial;
  input logic part_clear;
  input logic flag_clamp;
  input logic flag_sat;
  input logic itot_push;
  input logic itot_fifo_ready;
  input logic [2:0] itot_count;

  localparam int HISTORY = PIPE_LAT + 8;

  initial begin
    a_latency :
    assert (LAT == PIPE_LAT)
    else $error("vmd_force_pipe: latency %0d differs from PIPE_LAT %0d", LAT, PIPE_LAT);
  end

  // Input kinds
  logic entry_pair;
  logic entry_end;
  assign entry_pair = issue_valid && !issue_meta[ENT_IS_I_BIT] && !issue_meta[META_BUBBLE_BIT];
  assign entry_end  = issue_valid && (issue_meta[META_BUBBLE_BIT] ||
                                      (!issue_meta[ENT_IS_I_BIT] && issue_meta[META_LIST_END_BIT]));

  // Cycles since reset and since the last entry, saturating
  int since_reset;
  int since_issue;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      since_issue <= HISTORY;
    end else begin
      if (since_reset < HISTORY) since_reset <= since_reset + 1;
      if (issue_valid) since_issue <= 0;
      else if (since_issue < HISTORY) since_issue <= since_issue + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !j_valid && !itot_valid && !flag_clamp && !flag_sat);

  default disable iff (!rst_n);

  // Input rules
  a_bubble_ends_list :
  assert property (issue_valid && issue_meta[META_BUBBLE_BIT] |->
                   issue_meta[META_LIST_END_BIT] && !issue_meta[ENT_IS_I_BIT]);
  a_i_entry_plain :
  assert property (issue_valid && issue_meta[ENT_IS_I_BIT] |-> !issue_meta[META_LIST_END_BIT]);
  a_issue_valid_known :
  assert property (!$isunknown(issue_valid));
  a_issue_meta_known :
  assert property (issue_valid |-> !$isunknown(issue_meta));

  // Loads only into an empty pipeline
  a_load_when_empty :
  assert property (table_wr_valid || type_wr_valid |-> !issue_valid && since_issue >= LAT);

  // Fixed latency: one j contribution for every pair, none for other entries
  a_j_latency :
  assert property (since_reset >= LAT |-> j_valid == $past(entry_pair, LAT));
  a_j_after_reset :
  assert property (since_reset < LAT |-> !j_valid);
  a_j_atom :
  assert property (j_valid |-> j_con[CON_ATOM_LSB+:ATOM_W] == $past(
      issue_meta[ENT_ATOM_LSB+:ATOM_W], LAT
  ));

  // One i total for every list end or bubble, pushed with the last stage
  a_itot_latency :
  assert property (since_reset >= LAT |-> itot_push == $past(entry_end, LAT));
  a_itot_after_reset :
  assert property (since_reset < LAT |-> !itot_push);
  a_itot_no_overflow :
  assert property (itot_push |-> itot_fifo_ready);
  a_itot_count :
  assert property (int'(itot_count) <= ITOT_DEPTH);

  // i-total handshake
  a_itot_hold :
  assert property (itot_valid && !itot_ready |=> itot_valid && $stable(itot_con));

  // Outputs known
  a_control_known :
  assert property (!$isunknown({j_valid, itot_valid, flag_clamp, flag_sat}));
  a_j_known :
  assert property (j_valid |-> !$isunknown(j_con));
  a_itot_known :
  assert property (itot_valid |-> !$isunknown(itot_con));
  a_sums_known :
  assert property (!$isunknown({part_energy, part_virial}));

  // Flags belong to a pair, and a saturated pair flags every axis
  a_flags_with_pair :
  assert property (flag_clamp || flag_sat |-> j_valid);
  a_sat_flag :
  assert property (j_valid |-> flag_sat == (|j_con[CON_FLAGS_LSB+:FLAGS_W]));
  a_sat_all_axes :
  assert property (j_valid && flag_sat |-> &j_con[CON_FLAGS_LSB+:FLAGS_W]);

  // Partial sums settle once the pipeline is empty and clear to zero
  a_sums_settled :
  assert property (since_issue >= LAT + 4 && !part_clear |=> $stable(
      part_energy
  ) && $stable(
      part_virial
  ));
  a_sums_clear :
  assert property (part_clear && since_issue >= LAT + 4 |=> part_energy == '0 && part_virial == '0);

  // Coverage
  c_itot_full :
  cover property (int'(itot_count) == ITOT_DEPTH);
  c_itot_push_stalled :
  cover property (itot_push && itot_valid && !itot_ready);
  c_bubble :
  cover property (issue_valid && issue_meta[META_BUBBLE_BIT]);
  c_tags_back_to_back :
  cover property (entry_end && !issue_meta[ENT_LTAG_BIT] ##1
                  issue_valid && issue_meta[ENT_IS_I_BIT] && !issue_meta[ENT_LTAG_BIT]);
  c_clamp :
  cover property (flag_clamp);
  c_sat :
  cover property (flag_sat);
  c_wrap :
  cover property (itot_valid && itot_ready && |itot_con[CON_FLAGS_LSB+:FLAGS_W]);

endmodule
