// ============================================================================
// vmd_spread_prod_fv.sv : proof harness for the plane outer product
// ============================================================================

module vmd_spread_prod_fv (
    clk,
    advance,
    in_magnitude,
    in_negative,
    in_weight_x,
    in_weights_y,
    in_remainder_two_y,
    in_weights_z,
    in_remainder_two_z
);

  `include "vmd_defs.vh"

  localparam LATENCY = 7;
  localparam COUNT_W = 4;
  localparam W_W = SPREAD_WEIGHT_W;
  localparam V_W = SPREAD_VAL_W;
  localparam MAG_W = V_W - 1;
  localparam COLUMN_SUM_W = V_W + 2;
  localparam OUTER_BOUND_W = 14;
  localparam MIDDLE_BOUND_W = 15;
  localparam EXPLICIT = SPREAD_ORDER - 1;

  input logic clk;
  input logic advance;
  input logic [CHARGE_W-1:0] in_magnitude;
  input logic in_negative;
  input logic [W_W-1:0] in_weight_x;
  input logic [EXPLICIT*W_W-1:0] in_weights_y;
  input logic in_remainder_two_y;
  input logic [EXPLICIT*W_W-1:0] in_weights_z;
  input logic in_remainder_two_z;

  // ==========================================================================
  // Weights of the y and z axes
  // ==========================================================================

  // Bounds proved of the weight stage's explicit weights, which arrive
  // W(0) lowest, then the middle one and W(3)
  function automatic logic weights_bounded(input logic [EXPLICIT*W_W-1:0] weights);
    weights_bounded = weights[0+:W_W] >> OUTER_BOUND_W == '0 &&
        weights[W_W+:W_W] >> MIDDLE_BOUND_W == '0 && weights[2*W_W+:W_W] >> OUTER_BOUND_W == '0;
  endfunction

  always_comb begin
    assume (weights_bounded(in_weights_y));
    assume (weights_bounded(in_weights_z));
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [SPREAD_VALS*V_W-1:0] values;

  vmd_spread_prod u_dut (
      .clk               (clk),
      .advance           (advance),
      .in_magnitude      (in_magnitude),
      .in_negative       (in_negative),
      .in_weight_x       (in_weight_x),
      .in_weights_y      (in_weights_y),
      .in_remainder_two_y(in_remainder_two_y),
      .in_weights_z      (in_weights_z),
      .in_remainder_two_z(in_remainder_two_z),
      .out_values        (values)
  );

  // ==========================================================================
  // Filled stages
  // ==========================================================================

  logic [COUNT_W-1:0] advances_reg = '0;

  always_ff @(posedge clk) begin
    if (advance && advances_reg != LATENCY) advances_reg <= advances_reg + 1'b1;
  end

  wire rows_filled = advances_reg >= 4;
  wire filled = advances_reg == LATENCY;

  // ==========================================================================
  // Operands of the last remainders
  // ==========================================================================

  logic [             MAG_W-1:0] plane_d_reg;
  logic [SPREAD_ORDER*MAG_W-1:0] rows_g_reg;
  logic                          negative_g_reg;

  always_ff @(posedge clk) begin
    if (advance) begin
      plane_d_reg    <= u_dut.plane_c_reg;
      rows_g_reg     <= u_dut.rows_f_reg;
      negative_g_reg <= u_dut.negative_f_reg;
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  logic [COLUMN_SUM_W-1:0] row_sum;
  logic [SPREAD_ORDER-1:0] column_match;

  always_comb begin
    row_sum = '0;
    for (int b = 0; b < SPREAD_ORDER; b++) begin
      row_sum = row_sum + COLUMN_SUM_W'(u_dut.rows_reg[b*MAG_W+:MAG_W]);
    end
  end

  for (genvar b = 0; b < SPREAD_ORDER; b++) begin : g_column
    logic signed [COLUMN_SUM_W-1:0] sum;
    logic signed [COLUMN_SUM_W-1:0] expected;

    always_comb begin
      sum = '0;
      for (int e = 0; e < SPREAD_ORDER; e++) begin
        sum = sum + COLUMN_SUM_W'($signed(values[(b*SPREAD_ORDER+e)*V_W+:V_W]));
      end
    end

    assign expected = negative_g_reg ? -COLUMN_SUM_W'(rows_g_reg[b*MAG_W+:MAG_W]) :
        COLUMN_SUM_W'(rows_g_reg[b*MAG_W+:MAG_W]);
    assign column_match[b] = sum == expected;
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // Each half of an explicit product is at most its operand half shifted by
  // 14 for an outer weight or 15 for the middle one. An explicit product is
  // then at most a quarter or a half of its operand, so the three never
  // exceed the operand and the remainder never wraps.
  function automatic logic halves_bounded(input logic [MAG_W-1:0] high, input logic [2*W_W-1:0] low,
                                          input logic [MAG_W-1:0] operand, input int shift);
    logic [MAG_W-1:0] operand_high;
    logic [2*W_W-1:0] operand_low;
    operand_high = {{W_W{1'b0}}, operand[MAG_W-1:W_W]};
    operand_low = {{W_W{1'b0}}, operand[W_W-1:0]};
    halves_bounded = high <= operand_high << shift && low <= operand_low << shift;
  endfunction

  localparam int SHIFT[EXPLICIT] = '{OUTER_BOUND_W, MIDDLE_BOUND_W, OUTER_BOUND_W};

  logic [EXPLICIT-1:0] row_match;
  logic [SPREAD_ORDER*EXPLICIT-1:0] point_match;

  for (genvar e = 0; e < EXPLICIT; e++) begin : g_row_bound
    assign row_match[e] = halves_bounded(
        u_dut.g_row[e].high_reg, u_dut.g_row[e].low_reg, u_dut.plane_b_reg, SHIFT[e]
    );
  end

  for (genvar b = 0; b < SPREAD_ORDER; b++) begin : g_point_column
    for (genvar e = 0; e < EXPLICIT; e++) begin : g_point_bound
      assign point_match[b*EXPLICIT+e] = halves_bounded(
          u_dut.g_column[b].g_point[e].high_reg,
          u_dut.g_column[b].g_point[e].low_reg,
          u_dut.rows_e_reg[b*MAG_W+:MAG_W],
          SHIFT[e]
      );
    end
  end

  wire row_bounded = &row_match;
  wire point_bounded = &point_match;
  wire row_filled = advances_reg >= 2;
  wire point_filled = advances_reg >= 5;

  // ==========================================================================
  // Explicit products
  // ==========================================================================

  function automatic logic products_bounded(input logic [EXPLICIT*MAG_W-1:0] products,
                                            input logic [MAG_W-1:0] operand);
    products_bounded = products[0+:MAG_W] <= operand >> 2 &&
        products[MAG_W+:MAG_W] <= operand >> 1 && products[2*MAG_W+:MAG_W] <= operand >> 2;
  endfunction

  logic row_value_bounded;
  logic point_value_bounded;

  always_comb begin
    row_value_bounded = products_bounded(u_dut.row_explicit, u_dut.plane_c_reg);
    point_value_bounded = 1'b1;
    for (int b = 0; b < SPREAD_ORDER; b++) begin
      point_value_bounded = point_value_bounded &&
          products_bounded(u_dut.point_explicit[b*EXPLICIT*MAG_W+:EXPLICIT*MAG_W],
                           u_dut.rows_f_reg[b*MAG_W+:MAG_W]);
    end
  end

  wire row_value_filled = advances_reg >= 3;
  wire point_value_filled = advances_reg >= 6;

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every register of the stage shares the advance enable, so a stall only
  // repeats a state and the bounds need no stalls
`ifdef FV_STEADY
  always_comb assume (advance);
`endif

`ifdef FV_ROW_BOUND
  a_row_bound :
  assert property (@(posedge clk) !row_filled || row_bounded);
`endif

`ifdef FV_POINT_BOUND
  a_point_bound :
  assert property (@(posedge clk) !point_filled || point_bounded);
`endif

  // Products cut, so their bounds come from the tasks above
`ifdef FV_HALVES
  always_comb begin
    if (row_filled) assume (row_bounded);
    if (point_filled) assume (point_bounded);
  end
`endif

`ifdef FV_ROW_VALUE
  a_row_value_bound :
  assert property (@(posedge clk) !row_value_filled || row_value_bounded);
`endif

`ifdef FV_POINT_VALUE
  a_point_value_bound :
  assert property (@(posedge clk) !point_value_filled || point_value_bounded);
`endif

`ifdef FV_VALUES
  always_comb begin
    if (row_value_filled) assume (row_value_bounded);
    if (point_value_filled) assume (point_value_bounded);
  end
`endif

`ifdef FV_ROWS
  a_row_sum :
  assert property (@(posedge clk) !rows_filled || row_sum == COLUMN_SUM_W'(plane_d_reg));
`endif

`ifdef FV_COLUMN
  a_column_sum :
  assert property (@(posedge clk) !filled || column_match[`FV_COLUMN]);
`endif

  c_filled :
  cover property (@(posedge clk) filled && negative_g_reg && rows_g_reg != '0);

endmodule
