// ============================================================================
// vmd_pipe_groups_chk.sv : group sums against plain sums and a total
// ============================================================================

module vmd_pipe_groups_chk #(
    parameter SLICE_W = 32
) (
    clk,
    rst_n,
    add_pair,
    lj_low,
    coulomb_low,
    lj_high,
    coulomb_high,
    group_sel,
    group_rd_clear,
    group_clear,
    group_value,
    high_pair,
    carry,
    sums
);

  `include "vmd_defs.vh"

  localparam int S = SLICE_W;
  localparam int SUM_W = 2 * SLICE_W;

  input logic clk;
  input logic rst_n;
  input logic [GROUP_PAIRS-1:0] add_pair;
  input logic [S-1:0] lj_low;
  input logic [S-1:0] coulomb_low;
  input logic [S-1:0] lj_high;
  input logic [S-1:0] coulomb_high;
  input logic [GROUP_SUM_W-1:0] group_sel;
  input logic group_rd_clear;
  input logic group_clear;
  input logic [SUM_W-1:0] group_value;
  input logic [GROUP_PAIRS-1:0] high_pair;
  input logic [1:0] carry;
  input logic [GROUP_SUMS*SUM_W-1:0] sums;

  // ==========================================================================
  // Plain sums
  // ==========================================================================
  // Each plain sum takes the low half of a pair in its cycle and the high half
  // in the next, and a clear takes away what the sum held. The totals add
  // every addend of one energy and take away every cleared value.
  logic [GROUP_PAIRS-1:0] add_q;
  logic [      SUM_W-1:0] model     [GROUP_SUMS];
  logic [      SUM_W-1:0] model_next[GROUP_SUMS];
  logic [      SUM_W-1:0] held      [GROUP_SUMS];
  logic [      SUM_W-1:0] resolved  [GROUP_SUMS];
  logic [ GROUP_SUMS-1:0] cleared;
  logic [      SUM_W-1:0] total     [         2];
  logic [      SUM_W-1:0] total_next[         2];
  logic [      SUM_W-1:0] held_sum  [         2];

  always_comb begin
    for (int s = 0; s < GROUP_SUMS; s++) begin
      held[s] = sums[s*SUM_W+:SUM_W];
      cleared[s] = group_clear || (group_rd_clear && int'(group_sel) == s);
      resolved[s] = held[s] + ((carry[s%2] && high_pair[s/2]) ? (SUM_W'(1) << S) : '0);
    end
    for (int e = 0; e < 2; e++) begin
      total_next[e] = total[e];
      held_sum[e]   = '0;
    end
    for (int s = 0; s < GROUP_SUMS; s++) begin
      model_next[s] = model[s];
      if (cleared[s]) begin
        model_next[s]   = model_next[s] - held[s];
        total_next[s%2] = total_next[s%2] - held[s];
      end
      if (add_pair[s/2]) begin
        model_next[s]   = model_next[s] + SUM_W'((s % 2 == 1) ? coulomb_low : lj_low);
        total_next[s%2] = total_next[s%2] + SUM_W'((s % 2 == 1) ? coulomb_low : lj_low);
      end
      if (add_q[s/2]) begin
        model_next[s]   = model_next[s] + {((s % 2 == 1) ? coulomb_high : lj_high), {S{1'b0}}};
        total_next[s%2] = total_next[s%2] + {((s % 2 == 1) ? coulomb_high : lj_high), {S{1'b0}}};
      end
      held_sum[s%2] = held_sum[s%2] + resolved[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_q <= '0;
      for (int s = 0; s < GROUP_SUMS; s++) model[s] <= '0;
      total[0] <= '0;
      total[1] <= '0;
    end else begin
      add_q <= add_pair;
      for (int s = 0; s < GROUP_SUMS; s++) model[s] <= model_next[s];
      total[0] <= total_next[0];
      total[1] <= total_next[1];
    end
  end

  // Cycles since reset
  int age;
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < 4) age <= age + 1;
  end

  // Sums match their plain sums
  logic sums_match;
  always_comb begin
    sums_match = 1'b1;
    for (int s = 0; s < GROUP_SUMS; s++) begin
      if (resolved[s] != model[s]) sums_match = 1'b0;
    end
  end

  // Held value of the selected sum, and the one of the cycle before
  logic [SUM_W-1:0] selected;
  logic [SUM_W-1:0] selected_q;
  assign selected = int'(group_sel) < GROUP_SUMS ? held[group_sel] : '0;
  always_ff @(posedge clk) selected_q <= selected;

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic sums_zero;
  logic value_zero;
  logic addends_known;
  logic high_known;
  logic total_lj_match;
  logic total_coulomb_match;
  logic read_match;
  logic value_known;
  logic selected_held;
  logic sums_held;
  assign sums_zero           = sums == '0 && carry == '0 && high_pair == '0;
  assign value_zero          = group_value == '0;
  assign addends_known       = !$isunknown({lj_low, coulomb_low});
  assign high_known          = !$isunknown({lj_high, coulomb_high});
  assign total_lj_match      = held_sum[0] == total[0];
  assign total_coulomb_match = held_sum[1] == total[1];
  assign read_match          = group_value == selected_q;
  assign value_known         = !$isunknown(group_value);
  assign selected_held       = selected != '0;
  assign sums_held           = sums != '0;

  // ==========================================================================
  // Properties
  // ==========================================================================
  default clocking cb @(posedge clk);
  endclocking

  // Reset
  a_reset_sums :
  assert property (@(posedge clk) !rst_n |=> sums_zero);
  a_reset_value :
  assert property (@(posedge clk) !rst_n |=> value_zero);

  default disable iff (!rst_n);

  // Inputs
  a_control_known :
  assert property (!$isunknown({add_pair, group_sel, group_rd_clear, group_clear}));
  a_addends_known :
  assert property (|add_pair |-> addends_known);
  a_high_known :
  assert property (|add_q |-> high_known);
  a_one_pair :
  assert property ($onehot0(add_pair));
  a_sel_range :
  assert property (group_rd_clear |-> int'(group_sel) < GROUP_SUMS);

  // Each pair adds once: its high halves go to the pair of its low halves
  a_high_pair :
  assert property (high_pair == add_q);
  a_carry_with_pair :
  assert property (carry[0] || carry[1] |-> |high_pair);

  // Every sum equals its plain sum, and the ten sums of each energy equal
  // the total of that energy's addends less what was cleared
  a_sums :
  assert property (sums_match);
  a_total_lj :
  assert property (total_lj_match);
  a_total_coulomb :
  assert property (total_coulomb_match);

  // Read port
  a_read :
  assert property (age >= 1 |=> read_match);
  a_value_known :
  assert property (value_known);

  // Coverage
  c_same_pair_twice :
  cover property (|add_pair && add_pair == add_q);
  c_carry :
  cover property (|carry);
  c_read_clear :
  cover property (group_rd_clear && selected_held);
  c_clear_all :
  cover property (group_clear && sums_held);
  c_every_pair :
  cover property (add_pair == GROUP_PAIRS'(1) << (GROUP_PAIRS - 1));

endmodule
