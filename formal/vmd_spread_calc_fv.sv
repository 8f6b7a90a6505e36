// ============================================================================
// vmd_spread_calc_fv.sv : proof harness for the spread datapath
// ============================================================================

// One atom with free fractions, charge and grid size enters as its four
// planes on consecutive cycles with advance held high. The flow task proves
// that exactly four beats leave, the last one the datapath latency after the
// last plane entered. The plane task proves that each plane reaches the
// product stage with the charge magnitude and sign and the x weight of that
// plane.

`ifndef FV_LATENCY
`define FV_LATENCY 15
`endif

module vmd_spread_calc_fv (
    clk
);

  `include "vmd_defs.vh"

  localparam LATENCY = `FV_LATENCY;
  localparam STEP_W = 6;
  localparam [STEP_W-1:0] LAST_IN_STEP = 4;
  localparam [STEP_W-1:0] LAST_OUT_STEP = LAST_IN_STEP + LATENCY;
  localparam [STEP_W-1:0] FIRST_PROD_STEP = 9;
  localparam [STEP_W-1:0] LAST_PROD_STEP = FIRST_PROD_STEP + 3;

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
  // Operands of the plane product
  // ==========================================================================

  logic [       CHARGE_W-1:0] magnitude;
  logic [                1:0] prod_plane;
  logic [SPREAD_WEIGHT_W-1:0] plane_weight;
  logic                       operands_match;

  assign magnitude = charge_reg[CHARGE_W-1] ? -charge_reg : charge_reg;
  assign prod_plane = 2'(step_reg - FIRST_PROD_STEP);
  assign plane_weight = u_dut.weights_x[prod_plane*SPREAD_WEIGHT_W+:SPREAD_WEIGHT_W];
  assign operands_match = u_dut.u_prod.in_magnitude == magnitude &&
      u_dut.u_prod.in_negative == charge_reg[CHARGE_W-1] &&
      u_dut.u_prod.in_weight_x == plane_weight;

  // ==========================================================================
  // Beat count
  // ==========================================================================

  logic [2:0] seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
    end else if (out_valid) begin
      seen_reg <= seen_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FV_PLANE
  a_plane_operands :
  assert property (@(posedge clk) step_reg < FIRST_PROD_STEP || step_reg > LAST_PROD_STEP ||
                   operands_match);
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
