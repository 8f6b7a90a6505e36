// ============================================================================
// vmd_groups_chk.sv : top-level assertions for the group read-out
// ============================================================================

module vmd_groups_chk (
    clk,
    rst_n,
    issue_valid,
    groups_start,
    groups_busy,
    group_rd_clear,
    group_clear,
    gdata_valid,
    scatter_sdata_valid,
    sdata_valid,
    sdata_ready
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  // Cycles since a pair last entered a pipeline, held at its limit
  localparam AGE_LIMIT = (GROUP_LAT > PIPE_LAT) ? GROUP_LAT : PIPE_LAT;
  localparam AGE_W = $clog2(AGE_LIMIT + 1);

  input logic clk;
  input logic rst_n;
  input logic [NUM_PIPES-1:0] issue_valid;
  input logic groups_start;
  input logic groups_busy;
  input logic [NUM_PIPES-1:0] group_rd_clear;
  input logic group_clear;
  input logic gdata_valid;
  input logic scatter_sdata_valid;
  input logic sdata_valid;
  input logic sdata_ready;

  logic [AGE_W-1:0] pair_age;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      pair_age <= AGE_W'(AGE_LIMIT);
    end else if (issue_valid != '0) begin
      pair_age <= AGE_W'(1);
    end else if (pair_age != AGE_W'(AGE_LIMIT)) begin
      pair_age <= pair_age + AGE_W'(1);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The store data port carries one stream at a time
  a_one_stream :
  assert property (!(gdata_valid && scatter_sdata_valid));
  a_stream_valid :
  assert property (sdata_valid == (gdata_valid || scatter_sdata_valid));

  // No pair enters a pipeline while the group sums are read or cleared,
  // and every earlier pair has reached the sums when a read-out starts
  a_no_pair_in_readout :
  assert property (groups_busy || group_clear |-> issue_valid == '0);
  a_pairs_landed :
  assert property (groups_start || group_clear |-> pair_age >= AGE_W'(AGE_LIMIT));
  a_read_after_pairs :
  assert property (group_rd_clear != '0 |-> pair_age >= AGE_W'(GROUP_LAT));

  c_readout :
  cover property (groups_start);
  c_readout_held :
  cover property (gdata_valid && !sdata_ready);

endmodule
