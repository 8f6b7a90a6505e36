// ============================================================================
// vmd_spread_weights_fv.sv : proof harness for the spline weights
// ============================================================================

module vmd_spread_weights_fv (
    clk,
    advance,
    in_fraction,
    in_size
);

  `include "vmd_defs.vh"

  localparam LATENCY = 7;
  localparam EXPLICIT_LATENCY = 6;
  localparam COUNT_W = 4;
  localparam W_W = SPREAD_WEIGHT_W;
  localparam SUM_W = W_W + 2;
  localparam [SUM_W-1:0] WHOLE = SUM_W'(1) << W_W;
  localparam OUTER_BOUND_W = 14;
  localparam MIDDLE_BOUND_W = 15;

  input logic clk;
  input logic advance;
  input logic [POS_W-1:0] in_fraction;
  input logic [SPREAD_K_W-1:0] in_size;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [     (SPREAD_ORDER-1)*W_W-1:0] explicit_weights;
  logic                                 remainder_two;
  logic [             SPREAD_IDX_W-1:0] first_point;
  logic [         SPREAD_ORDER*W_W-1:0] weights;
  logic [SPREAD_ORDER*SPREAD_IDX_W-1:0] points;

  vmd_spread_weights u_dut (
      .clk              (clk),
      .advance          (advance),
      .in_fraction      (in_fraction),
      .in_size          (in_size),
      .out_explicit     (explicit_weights),
      .out_remainder_two(remainder_two),
      .out_first_point  (first_point),
      .out_weights      (weights),
      .out_points       (points)
  );

  // ==========================================================================
  // Filled stages
  // ==========================================================================

  // Registers of the design start free, so an output holds an axis only
  // after every stage in front of it has advanced once
  logic [COUNT_W-1:0] advances_reg = '0;

  always_ff @(posedge clk) begin
    if (advance && advances_reg != LATENCY) advances_reg <= advances_reg + 1'b1;
  end

  wire explicit_filled = advances_reg >= EXPLICIT_LATENCY;
  wire filled = advances_reg == LATENCY;

  // ==========================================================================
  // Weight sum
  // ==========================================================================

  logic [SUM_W-1:0] weight_sum;

  always_comb begin
    weight_sum = '0;
    for (int i = 0; i < SPREAD_ORDER; i++) begin
      weight_sum = weight_sum + SUM_W'(weights[i*W_W+:W_W]);
    end
  end

  // ==========================================================================
  // Explicit weights
  // ==========================================================================

  wire [W_W-1:0] weight_first = explicit_weights[0+:W_W];
  wire [W_W-1:0] weight_middle = explicit_weights[W_W+:W_W];
  wire [W_W-1:0] weight_last = explicit_weights[2*W_W+:W_W];

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FV_WEIGHTS
  a_weight_sum :
  assert property (@(posedge clk) !filled || weight_sum == WHOLE);
`endif

  // The product stage relies on these to keep its remainders from wrapping
`ifdef FV_BOUNDS
  a_weight_bounds :
  assert property (@(posedge clk) !explicit_filled || (weight_first >> OUTER_BOUND_W == '0 &&
                                                       weight_last >> OUTER_BOUND_W == '0 &&
                                                       weight_middle >> MIDDLE_BOUND_W == '0));
`endif

  c_filled :
  cover property (@(posedge clk) filled && remainder_two);

endmodule
