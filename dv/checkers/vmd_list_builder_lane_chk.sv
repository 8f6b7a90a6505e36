// ============================================================================
// vmd_list_builder_lane_chk.sv : filter lane shift decisions
// ============================================================================

module vmd_list_builder_lane_chk (
    clk,
    rst_n,
    norm_neg,
    b_above_reg,
    b_below_reg,
    a_above_reg,
    a_below_reg
);

  localparam int TERMS = 6;

  input logic clk;
  input logic rst_n;
  input logic [TERMS-1:0] norm_neg;
  input logic b_above_reg;
  input logic b_below_reg;
  input logic a_above_reg;
  input logic a_below_reg;

  logic b_known;
  logic a_known;
  logic a_shift;
  logic b_shift;
  assign b_known = !$isunknown({b_above_reg, b_below_reg});
  assign a_known = !$isunknown({a_above_reg, a_below_reg});
  assign b_shift = b_above_reg || b_below_reg;
  assign a_shift = a_above_reg || a_below_reg;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The half boxes are never negative, so a component is never above one and
  // below the other.
  a_b_one_way :
  assert property (b_known |-> !(b_above_reg && b_below_reg));
  a_a_one_way :
  assert property (a_known |-> !(a_above_reg && a_below_reg));

  // Shifts in each direction, both axes one after the other, and a b shift
  // with a negative bx
  c_b_down :
  cover property (b_known && b_above_reg);
  c_b_up :
  cover property (b_known && b_below_reg);
  c_a_down :
  cover property (a_known && a_above_reg);
  c_a_up :
  cover property (a_known && a_below_reg);
  c_b_then_a :
  cover property (b_known && b_shift ##1 a_known && a_shift);
  c_b_tilt_neg :
  cover property (b_known && b_shift && norm_neg[3]);

endmodule
