// ============================================================================
// vmd_spread_calc.v : charge-spreading weights and grid beat values
// ============================================================================

module vmd_spread_calc (
    clk,
    rst_n,
    advance,
    flush,
    in_valid,
    in_pos,
    in_charge,
    in_plane,
    in_grid,
    in_last,
    out_valid,
    out_data,
    out_index,
    out_last,
    busy
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Pipeline control
  input wire advance;
  input wire flush;
  output wire busy;

  // One beat: atom fields, plane and grid size
  input wire in_valid;
  input wire [3*POS_W-1:0] in_pos;
  input wire [CHARGE_W-1:0] in_charge;
  input wire [1:0] in_plane;
  input wire [SPREAD_GRID_W-1:0] in_grid;
  input wire in_last;

  // Grid beat
  output wire out_valid;
  output wire [BEAT_W-1:0] out_data;
  output wire [SPREAD_INDEX_W-1:0] out_index;
  output wire out_last;

  // ==========================================================================
  // Latency
  // ==========================================================================
  // Advancing cycles from a beat taken to the beat presented, 15 in all. The
  // weight unit takes the x axis with plane 0 in the input register and y
  // and z in the next two advancing cycles. Plane 0 then finds the x weights
  // of the seventh stage and the explicit y weights of the sixth at the
  // product input (position 8), and the explicit z weights at position 9.
  localparam WEIGHTS_LAT = 7;
  localparam PROD_LAT = 7;
  localparam CALC_LAT = 1 + WEIGHTS_LAT + PROD_LAT;

  localparam FEED_Y_POS = 2;
  localparam FEED_Z_POS = 3;
  localparam LOAD_XY_POS = 1 + WEIGHTS_LAT;
  localparam LOAD_Z_POS = LOAD_XY_POS + 1;
  localparam HOLD_Z_POS = LOAD_XY_POS + 3;

  localparam ORDER = SPREAD_ORDER;
  localparam W_W = SPREAD_WEIGHT_W;
  localparam P_W = SPREAD_IDX_W;
  localparam EXPLICIT_W = (ORDER - 1) * W_W;
  localparam LATER_W = ORDER - 1;
  localparam FRONT_W = 1 + 2 + 1 + CHARGE_W;

  // ==========================================================================
  // Valid bits and atom starts
  // ==========================================================================
  // Bit k - 1 belongs to the beat at position k. A start is a valid plane 0.
  reg [CALC_LAT-1:0] valid_reg;
  reg [HOLD_Z_POS-1:0] start_reg;

  wire in_start = in_valid && (in_plane == 2'd0);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {CALC_LAT{1'b0}};
      start_reg <= {HOLD_Z_POS{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[CALC_LAT-2:0], in_valid};
      start_reg <= {start_reg[HOLD_Z_POS-2:0], in_start};
    end
  end

  wire feed_y = start_reg[FEED_Y_POS-1];
  wire feed_z = start_reg[FEED_Z_POS-1];
  wire load_xy = advance && start_reg[LOAD_XY_POS-1];
  wire load_z = advance && start_reg[LOAD_Z_POS-1];
  wire hold_z = advance && start_reg[HOLD_Z_POS-1];

  assign out_valid = valid_reg[CALC_LAT-1];
  assign busy      = |valid_reg;

  // ==========================================================================
  // Input register
  // ==========================================================================
  // The atom fields are taken with plane 0 only and kept for the y and z
  // passes of the weight unit, so planes 1 to 3 must carry the same atom.
  reg [3*POS_W-1:0] pos_reg;
  reg [CHARGE_W-1:0] charge_reg;
  reg [SPREAD_GRID_W-1:0] grid_reg;
  reg [1:0] plane_reg;
  reg last_reg;

  always @(posedge clk) begin
    if (advance && in_start) begin
      pos_reg    <= in_pos;
      charge_reg <= in_charge;
      grid_reg   <= in_grid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      plane_reg <= in_plane;
      last_reg  <= in_last;
    end
  end

  // ==========================================================================
  // Charge magnitude and beat fields beside the weights
  // ==========================================================================
  wire negative = charge_reg[CHARGE_W-1];
  wire [CHARGE_W-1:0] magnitude = negative ? -charge_reg : charge_reg;

  reg [FRONT_W-1:0] front_reg[1:WEIGHTS_LAT];
  integer i;

  always @(posedge clk) begin
    if (advance) begin
      front_reg[1] <= {last_reg, plane_reg, negative, magnitude};
      for (i = 2; i <= WEIGHTS_LAT; i = i + 1) begin
        front_reg[i] <= front_reg[i-1];
      end
    end
  end

  wire [FRONT_W-1:0] front = front_reg[WEIGHTS_LAT];
  wire front_last = front[FRONT_W-1];
  wire [1:0] front_plane = front[FRONT_W-2-:2];
  wire front_negative = front[CHARGE_W];
  wire [CHARGE_W-1:0] front_magnitude = front[CHARGE_W-1:0];

  // ==========================================================================
  // Weight unit, one axis per advancing cycle
  // ==========================================================================
  reg [POS_W-1:0] feed_fraction;
  reg [SPREAD_K_W-1:0] feed_size;

  always @(*) begin
    if (feed_y) begin
      feed_fraction = pos_reg[POS_W+:POS_W];
      feed_size     = grid_reg[SPREAD_KY_LSB+:SPREAD_K_W];
    end else if (feed_z) begin
      feed_fraction = pos_reg[2*POS_W+:POS_W];
      feed_size     = grid_reg[SPREAD_KZ_LSB+:SPREAD_K_W];
    end else begin
      feed_fraction = pos_reg[0+:POS_W];
      feed_size     = grid_reg[SPREAD_KX_LSB+:SPREAD_K_W];
    end
  end

  wire [EXPLICIT_W-1:0] unit_explicit;
  wire unit_remainder_two;
  wire [P_W-1:0] unit_first_point;
  wire [ORDER*W_W-1:0] unit_weights;
  wire [ORDER*P_W-1:0] unit_points;

  vmd_spread_weights u_weights (
      .clk              (clk),
      .advance          (advance),
      .in_fraction      (feed_fraction),
      .in_size          (feed_size),
      .out_explicit     (unit_explicit),
      .out_remainder_two(unit_remainder_two),
      .out_first_point  (unit_first_point),
      .out_weights      (unit_weights),
      .out_points       (unit_points)
  );

  // ==========================================================================
  // Weights held for the atom
  // ==========================================================================
  // Each set is loaded as plane 0 passes one position and read by the four
  // planes at the next, so a set is replaced only once the last plane of its
  // atom has read it. Plane 0 reads its x weight and point straight from the
  // unit, because the set is loaded in its own cycle.
  reg [LATER_W*W_W-1:0] x_weights_reg;
  reg [LATER_W*P_W-1:0] x_points_reg;
  reg [EXPLICIT_W-1:0] y_weights_reg;
  reg y_two_reg;
  reg [P_W-1:0] y_point_reg;
  reg [EXPLICIT_W-1:0] z_early_weights_reg;
  reg z_early_two_reg;
  reg [P_W-1:0] z_early_point_reg;
  reg [EXPLICIT_W-1:0] z_weights_reg;
  reg z_two_reg;
  reg [P_W-1:0] z_point_reg;

  always @(posedge clk) begin
    if (load_xy) begin
      x_weights_reg <= unit_weights[ORDER*W_W-1:W_W];
      x_points_reg  <= unit_points[ORDER*P_W-1:P_W];
      y_weights_reg <= unit_explicit;
      y_two_reg     <= unit_remainder_two;
      y_point_reg   <= unit_first_point;
    end
    if (load_z) begin
      z_early_weights_reg <= unit_explicit;
      z_early_two_reg     <= unit_remainder_two;
      z_early_point_reg   <= unit_first_point;
    end
    if (hold_z) begin
      z_weights_reg <= z_early_weights_reg;
      z_two_reg     <= z_early_two_reg;
      z_point_reg   <= z_early_point_reg;
    end
  end

  // Weight and point of this plane
  wire [ORDER*W_W-1:0] plane_weights = {x_weights_reg, unit_weights[0+:W_W]};
  wire [ORDER*P_W-1:0] plane_points = {x_points_reg, unit_points[0+:P_W]};
  wire [W_W-1:0] weight_x = plane_weights[front_plane*W_W+:W_W];
  wire [P_W-1:0] point_x = plane_points[front_plane*P_W+:P_W];

  // ==========================================================================
  // Products
  // ==========================================================================
  vmd_spread_prod u_prod (
      .clk               (clk),
      .advance           (advance),
      .in_magnitude      (front_magnitude),
      .in_negative       (front_negative),
      .in_weight_x       (weight_x),
      .in_weights_y      (y_weights_reg),
      .in_remainder_two_y(y_two_reg),
      .in_weights_z      (z_weights_reg),
      .in_remainder_two_z(z_two_reg),
      .out_values        (out_data)
  );

  // ==========================================================================
  // Index and last beside the products
  // ==========================================================================
  // The y point joins at position 9 and the z point at position 12, where the
  // products read the weight sets of the same axes.
  localparam XY_W = 1 + 2 * P_W;
  localparam XYZ_W = 1 + SPREAD_INDEX_W;
  localparam XY_STAGES = 3;
  localparam XYZ_STAGES = PROD_LAT - XY_STAGES - 1;

  reg [P_W:0] index_x_reg;
  reg [XY_W-1:0] index_xy_reg[0:XY_STAGES-1];
  reg [XYZ_W-1:0] index_xyz_reg[0:XYZ_STAGES-1];
  integer j;

  always @(posedge clk) begin
    if (advance) begin
      index_x_reg <= {front_last, point_x};
      index_xy_reg[0] <= {index_x_reg[P_W], y_point_reg, index_x_reg[P_W-1:0]};
      for (j = 1; j < XY_STAGES; j = j + 1) begin
        index_xy_reg[j] <= index_xy_reg[j-1];
      end
      index_xyz_reg[0] <= {
        index_xy_reg[XY_STAGES-1][XY_W-1], z_point_reg, index_xy_reg[XY_STAGES-1][XY_W-2:0]
      };
      for (j = 1; j < XYZ_STAGES; j = j + 1) begin
        index_xyz_reg[j] <= index_xyz_reg[j-1];
      end
    end
  end

  assign out_index = index_xyz_reg[XYZ_STAGES-1][SPREAD_INDEX_W-1:0];
  assign out_last  = index_xyz_reg[XYZ_STAGES-1][XYZ_W-1];

endmodule
