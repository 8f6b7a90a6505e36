// ============================================================================
// vmd_force_pipe_chk.sv : latency, i-total, group and load rules
// ============================================================================

module vmd_force_pipe_chk #(
    parameter LAT        = 44,
    parameter GEOM_OUT   = 17,
    parameter KMUL_OUT   = 32,
    parameter ENERGY_OUT = 36,
    parameter GROUP_OUT  = 35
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
    itot_count,
    atom_rec,
    run_set0,
    run_set1,
    group_sel,
    group_rd_clear,
    group_clear,
    group_value,
    lookup,
    lane_ctl_geom,
    lane_energy,
    energy_pair,
    energy,
    group_add,
    lj_energy_low,
    lj_energy_high,
    coulomb_energy_low,
    coulomb_energy_high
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
  input logic [REC_W-1:0] atom_rec;
  input logic [RUN_SET_W-1:0] run_set0;
  input logic [RUN_SET_W-1:0] run_set1;
  input logic [GROUP_SUM_W-1:0] group_sel;
  input logic group_rd_clear;
  input logic group_clear;
  input logic [ENERGY_W-1:0] group_value;
  input logic lookup;
  input logic [6:0] lane_ctl_geom;
  input logic [3*ENERGY_W-1:0] lane_energy;
  input logic energy_pair;
  input logic [ENERGY_W-1:0] energy;
  input logic [GROUP_PAIRS-1:0] group_add;
  input logic [ENERGY_W/2-1:0] lj_energy_low;
  input logic [ENERGY_W/2-1:0] lj_energy_high;
  input logic [ENERGY_W/2-1:0] coulomb_energy_low;
  input logic [ENERGY_W/2-1:0] coulomb_energy_high;

  localparam int HISTORY = PIPE_LAT + 8;

  // The group sums take a pair's low halves two cycles before they are exact
  localparam int GROUP_ADD = GROUP_LAT - 2;
  localparam int LANE_DELAY = KMUL_OUT - GEOM_OUT;
  localparam int SPLIT_DELAY = ENERGY_OUT - GROUP_ADD - 1;

  initial begin
    a_latency :
    assert (LAT == PIPE_LAT)
    else $error("vmd_force_pipe: latency %0d differs from PIPE_LAT %0d", LAT, PIPE_LAT);
    a_group_latency :
    assert (GROUP_OUT == GROUP_LAT)
    else
      $error("vmd_force_pipe: group latency %0d differs from GROUP_LAT %0d", GROUP_OUT, GROUP_LAT);
    a_group_after_energy :
    assert (GROUP_ADD > KMUL_OUT && SPLIT_DELAY >= 1)
    else $error("vmd_force_pipe: group sums take stage %0d", GROUP_ADD);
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

  // ==========================================================================
  // Group sums
  // ==========================================================================
  // Group pair p of groups a and b, numbered by (min, max)
  function automatic int group_pair(input int a, input int b);
    int low;
    int high;
    low  = a < b ? a : b;
    high = a < b ? b : a;
    return low * (7 - low) / 2 + high;
  endfunction

  // i groups of the two list tags, and the one-hot add each pair should make.
  // A pair reads its run set in the cycle after its input.
  logic [ATOM_GROUP_W-1:0] i_group_reg  [2];
  logic                    pending_pair;
  logic                    pending_rtag;
  logic [ GROUP_PAIRS-1:0] pending_hot;
  logic [ GROUP_PAIRS-1:0] expect_add;
  logic [   RUN_SET_W-1:0] pending_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_group_reg[0] <= '0;
      i_group_reg[1] <= '0;
      pending_pair   <= 1'b0;
    end else begin
      if (issue_valid && issue_meta[ENT_IS_I_BIT]) begin
        i_group_reg[issue_meta[ENT_LTAG_BIT]] <= atom_rec[REC_GROUP_LSB+:ATOM_GROUP_W];
      end
      pending_pair <= entry_pair;
    end
    pending_rtag <= issue_meta[ENT_RTAG_BIT];
    pending_hot <= GROUP_PAIRS'(1) << group_pair(
        int'(i_group_reg[issue_meta[ENT_LTAG_BIT]]), int'(atom_rec[REC_GROUP_LSB+:ATOM_GROUP_W])
    );
  end

  assign pending_set = pending_rtag ? run_set1 : run_set0;
  assign expect_add  = pending_pair && pending_set[RUN_GROUPS_BIT] ? pending_hot : '0;

  // The energies that the group sums take for a pair, as one 64-bit sum at
  // the cycle of its high halves
  logic [ENERGY_W/2-1:0] lj_low_q;
  logic [ENERGY_W/2-1:0] coulomb_low_q;
  logic [  ENERGY_W-1:0] split_sum;

  always_ff @(posedge clk) begin
    lj_low_q      <= lj_energy_low;
    coulomb_low_q <= coulomb_energy_low;
  end

  assign split_sum = {lj_energy_high, lj_low_q} + {coulomb_energy_high, coulomb_low_q};

  // Lanes evaluated for the pair in the geometry's last stage
  logic [2:0] lane_used;
  assign lane_used = {3{lookup}} & {
    lane_ctl_geom[CMAP_ELEC_ON], lane_ctl_geom[CMAP_REP_ON], lane_ctl_geom[CMAP_DISP_ON]
  };

  // ==========================================================================
  // Histories
  // ==========================================================================
  // Each history is a ring with one entry written a cycle, so that the entry
  // at its write slot is as many cycles old as the ring is long.
  localparam int ADD_DELAY = GROUP_ADD - 1;

  logic                   pair_ring  [        LAT];
  logic                   end_ring   [        LAT];
  logic [GROUP_PAIRS-1:0] add_ring   [  ADD_DELAY];
  logic [   ENERGY_W-1:0] split_ring [SPLIT_DELAY];
  logic [            2:0] lane_ring  [ LANE_DELAY];
  int                     entry_slot;
  int                     add_slot;
  int                     split_slot;
  int                     lane_slot;

  always @(posedge clk) begin
    pair_ring[entry_slot]  <= entry_pair;
    end_ring[entry_slot]   <= entry_end;
    add_ring[add_slot]     <= expect_add;
    split_ring[split_slot] <= split_sum;
    lane_ring[lane_slot]   <= lane_used;
    entry_slot             <= entry_slot == LAT - 1 ? 0 : entry_slot + 1;
    add_slot               <= add_slot == ADD_DELAY - 1 ? 0 : add_slot + 1;
    split_slot             <= split_slot == SPLIT_DELAY - 1 ? 0 : split_slot + 1;
    lane_slot              <= lane_slot == LANE_DELAY - 1 ? 0 : lane_slot + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic meta_known;
  logic j_latency_match;
  logic itot_latency_match;
  logic j_con_known;
  logic itot_con_known;
  logic sums_known;
  logic sums_zero;
  logic sat_flag_match;
  logic sat_all_axes;
  logic group_add_match;
  logic group_split_match;
  logic group_value_known;
  assign meta_known         = !$isunknown(issue_meta);
  assign j_latency_match    = j_valid == pair_ring[entry_slot];
  assign itot_latency_match = itot_push == end_ring[entry_slot];
  assign j_con_known        = !$isunknown(j_con);
  assign itot_con_known     = !$isunknown(itot_con);
  assign sums_known         = !$isunknown({part_energy, part_virial});
  assign sums_zero          = part_energy == '0 && part_virial == '0;
  assign sat_flag_match     = flag_sat == (|j_con[CON_FLAGS_LSB+:FLAGS_W]);
  assign sat_all_axes       = &j_con[CON_FLAGS_LSB+:FLAGS_W];
  assign group_add_match    = group_add == add_ring[add_slot];
  assign group_split_match  = split_ring[split_slot] == energy;
  assign group_value_known  = !$isunknown(group_value);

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
  assert property (issue_valid |-> meta_known);

  // Loads only into an empty pipeline
  a_load_when_empty :
  assert property (table_wr_valid || type_wr_valid |-> !issue_valid && since_issue >= LAT);

  // Fixed latency: one j contribution for every pair, none for other entries
  a_j_latency :
  assert property (since_reset >= LAT |-> j_latency_match);
  a_j_after_reset :
  assert property (since_reset < LAT |-> !j_valid);
  a_j_atom :
  assert property (j_valid |-> j_con[CON_ATOM_LSB+:ATOM_W] == $past(
      issue_meta[ENT_ATOM_LSB+:ATOM_W], LAT
  ));

  // One i total for every list end or bubble, pushed with the last stage
  a_itot_latency :
  assert property (since_reset >= LAT |-> itot_latency_match);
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
  assert property (j_valid |-> j_con_known);
  a_itot_known :
  assert property (itot_valid |-> itot_con_known);
  a_sums_known :
  assert property (sums_known);

  // Flags belong to a pair, and a saturated pair flags every axis
  a_flags_with_pair :
  assert property (flag_clamp || flag_sat |-> j_valid);
  a_sat_flag :
  assert property (j_valid |-> sat_flag_match);
  a_sat_all_axes :
  assert property (j_valid && flag_sat |-> sat_all_axes);

  // Partial sums settle once the pipeline is empty and clear to zero
  a_sums_settled :
  assert property (since_issue >= LAT + 4 && !part_clear |=> $stable(
      part_energy
  ) && $stable(
      part_virial
  ));
  a_sums_clear :
  assert property (part_clear && since_issue >= LAT + 4 |=> sums_zero);

  // Every pair with groups adds once into the one-hot group pair of its two
  // groups, and nothing else adds
  a_group_add :
  assert property (since_reset >= GROUP_ADD |-> group_add_match);
  a_group_add_after_reset :
  assert property (since_reset < GROUP_ADD |-> group_add == '0);
  a_group_one_pair :
  assert property ($onehot0(group_add));

  // The two addends of every pair add up to the energy that the potential
  // energy sum receives, whatever the energy flag
  a_group_split :
  assert property (since_reset >= ENERGY_OUT && energy_pair |-> group_split_match);

  // A lane that is off, and every lane of a pair outside the cutoff or of an
  // entry that is no pair, gives zero energy
  for (genvar lane = 0; lane < 3; lane++) begin : g_lane_zero
    logic lane_off;
    logic lane_zero;
    assign lane_off  = since_reset >= KMUL_OUT && !lane_ring[lane_slot][lane];
    assign lane_zero = lane_energy[lane*ENERGY_W+:ENERGY_W] == '0;

    a_lane_zero :
    assert property (lane_off |-> lane_zero);
  end

  // Group read port
  a_group_value_known :
  assert property (group_value_known);
  a_group_controls_known :
  assert property (!$isunknown({group_sel, group_rd_clear, group_clear}));

  // Coverage
  c_group_add :
  cover property (|group_add);
  c_group_same_pair :
  cover property (|group_add && group_add == $past(group_add));
  c_group_outside :
  cover property (|group_add && !$past(lookup, GROUP_ADD - GEOM_OUT));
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
