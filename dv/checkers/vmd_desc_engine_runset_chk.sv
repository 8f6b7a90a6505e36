// ============================================================================
// vmd_desc_engine_runset_chk.sv : assertions for the run register sets
// ============================================================================

module vmd_desc_engine_runset_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         load_valid,
    input logic         load_tag,
    input logic [295:0] run_set0,
    input logic [295:0] run_set1,
    input logic [  5:0] top,
    input logic [ 31:0] floor
);

  // Fields of a run set
  localparam CUTOFF2_LSB = 96;
  localparam FLOOR_LSB = 128;
  localparam TOP_LSB = 186;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({load_valid, run_set0, run_set1}));

  // A set changes only when a run with its tag loads it
  a_set0_written :
  assert property (!(load_valid && !load_tag) |=> $stable(run_set0));
  a_set1_written :
  assert property (!(load_valid && load_tag) |=> $stable(run_set1));

  // The sampled floor lies in the table: 2^(T-8) <= F <= 2^T - 1
  a_top_range :
  assert property (top <= 6'd32);
  a_floor_low :
  assert property (top >= 6'd9 |-> floor >= (32'd1 << (top - 6'd8)));
  a_floor_high :
  assert property (top >= 6'd9 && top < 6'd32 |-> floor < (32'd1 << top));
  a_set_top :
  assert property (load_valid |=> (load_tag ? run_set1[TOP_LSB+:6] : run_set0[TOP_LSB+:6]) == $past(
      top
  ));
  a_set_floor :
  assert property (load_valid |=>
      (load_tag ? run_set1[FLOOR_LSB+:32] : run_set0[FLOOR_LSB+:32]) == $past(
      floor
  ));

  c_load0 :
  cover property (load_valid && !load_tag);
  c_load1 :
  cover property (load_valid && load_tag);

endmodule
