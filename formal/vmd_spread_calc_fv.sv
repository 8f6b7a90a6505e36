// ============================================================================
// vmd_spread_calc_fv.sv : proof harness for the spread datapath
// ============================================================================

// One atom with free fractions, charge and grid size enters as its four
// planes on consecutive cycles with advance held high. The flow task proves
// that exactly four beats leave, the last one the datapath latency after the
// last plane entered. The sum task asserts that they sum to exactly q x 2^16.

`ifndef FV_LATENCY
`define FV_LATENCY 15
`endif

module vmd_spread_calc_fv (
    clk
);

  `include "vmd_defs.vh"

  localparam LATENCY = `FV_LATENCY;
  localparam STEP_W = 6;
  localparam SUM_W = 40;
  localparam [STEP_W-1:0] LAST_IN_STEP = 4;
  localparam [STEP_W-1:0] LAST_OUT_STEP = LAST_IN_STEP + LATENCY;

  input logic clk;

  // ==========================================================================
  // Atom
  // ==========================================================================

  // Registers with no reset that only hold their value, so the atom is free
  // but the same on every plane
  logic [      3*POS_W-1:0] pos_reg;
  logic [     CHARGE_W-1:0] charge_reg;
  logic [SPREAD_GRID_W-1:0] grid_reg;

  always_ff @(posedge clk) begin
    pos_reg    <= pos_reg;
    charge_reg <= charge_reg;
    grid_reg   <= grid_reg;
  end

  always_comb begin
    assume (int'(grid_reg[SPREAD_KX_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
    assume (int'(grid_reg[SPREAD_KY_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
    assume (int'(grid_reg[SPREAD_KZ_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Reset in step 0, planes 0 to 3 in steps 1 to 4
  logic [STEP_W-1:0] step_reg = '0;
  logic              rst_n;
  logic              in_valid;
  logic [       1:0] in_plane;

  always_ff @(posedge clk) begin
    if (step_reg != '1) step_reg <= step_reg + 1'b1;
  end

  assign rst_n    = step_reg != '0;
  assign in_valid = step_reg >= 1 && step_reg <= LAST_IN_STEP;
  assign in_plane = 2'(step_reg - 1'b1);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                      out_valid;
  logic [        BEAT_W-1:0] out_data;
  logic [SPREAD_INDEX_W-1:0] out_index;
  logic                      out_last;
  logic                      busy;

  vmd_spread_calc u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (1'b1),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_pos   (pos_reg),
      .in_charge(charge_reg),
      .in_plane (in_plane),
      .in_grid  (grid_reg),
      .in_last  (step_reg == LAST_IN_STEP),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_index(out_index),
      .out_last (out_last),
      .busy     (busy)
  );

  // ==========================================================================
  // Sum of the beats
  // ==========================================================================

  logic signed [SUM_W-1:0] beat_sum;
  logic signed [SUM_W-1:0] sum_reg;
  logic        [      2:0] seen_reg;
  logic signed [SUM_W-1:0] expected;

  always_comb begin
    beat_sum = '0;
    for (int i = 0; i < SPREAD_VALS; i++) begin
      beat_sum = beat_sum + SUM_W'($signed(out_data[i*SPREAD_VAL_W+:SPREAD_VAL_W]));
    end
  end

  assign expected = SUM_W'($signed(charge_reg)) <<< 16;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_reg  <= '0;
      seen_reg <= '0;
    end else if (out_valid) begin
      sum_reg  <= sum_reg + beat_sum;
      seen_reg <= seen_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FV_SUM
  a_charge_sum :
  assert property (@(posedge clk) !rst_n || !out_valid || seen_reg != 3'd3 ||
                   sum_reg + beat_sum == expected);
`endif

`ifdef FV_FLOW
  a_four_beats :
  assert property (@(posedge clk) step_reg <= LAST_OUT_STEP || seen_reg == 3'd4);
  a_no_fifth :
  assert property (@(posedge clk) !rst_n || !out_valid || seen_reg < 3'd4);
`endif

  c_atom_out :
  cover property (@(posedge clk) rst_n && seen_reg == 3'd4 && charge_reg[CHARGE_W-1]);

endmodule
