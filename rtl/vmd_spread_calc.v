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
  // Advancing cycles from a beat taken to the beat presented, 15 in all
  localparam WEIGHTS_LAT = 7;
  localparam PROD_LAT = 7;
  localparam CALC_LAT = 1 + WEIGHTS_LAT + PROD_LAT;

  localparam W_W = SPREAD_WEIGHT_W;
  localparam WEIGHTS_W = SPREAD_ORDER * W_W;
  localparam FRONT_W = 1 + 2 + 1 + CHARGE_W;
  localparam BACK_W = 1 + SPREAD_INDEX_W;

  // ==========================================================================
  // Valid bits
  // ==========================================================================
  reg [CALC_LAT-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {CALC_LAT{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[CALC_LAT-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[CALC_LAT-1];
  assign busy      = |valid_reg;

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg [3*POS_W-1:0] pos_reg;
  reg [CHARGE_W-1:0] charge_reg;
  reg [1:0] plane_reg;
  reg [SPREAD_GRID_W-1:0] grid_reg;
  reg last_reg;

  always @(posedge clk) begin
    if (advance) begin
      pos_reg    <= in_pos;
      charge_reg <= in_charge;
      plane_reg  <= in_plane;
      grid_reg   <= in_grid;
      last_reg   <= in_last;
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
  // Weights and points per axis
  // ==========================================================================
  wire [WEIGHTS_W-1:0] weights_x;
  wire [WEIGHTS_W-1:0] weights_y;
  wire [WEIGHTS_W-1:0] weights_z;
  wire remainder_two_y;
  wire remainder_two_z;
  wire [SPREAD_IDX_W-1:0] point_x;
  wire [SPREAD_IDX_W-1:0] point_y;
  wire [SPREAD_IDX_W-1:0] point_z;

  // Remainder index unused on x
  /* verilator lint_off UNUSEDSIGNAL */
  wire remainder_two_x;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_spread_weights u_weights_x (
      .clk              (clk),
      .advance          (advance),
      .in_fraction      (pos_reg[0+:POS_W]),
      .in_size          (grid_reg[SPREAD_KX_LSB+:SPREAD_K_W]),
      .in_offset        (plane_reg),
      .out_weights      (weights_x),
      .out_remainder_two(remainder_two_x),
      .out_point        (point_x)
  );

  vmd_spread_weights u_weights_y (
      .clk              (clk),
      .advance          (advance),
      .in_fraction      (pos_reg[POS_W+:POS_W]),
      .in_size          (grid_reg[SPREAD_KY_LSB+:SPREAD_K_W]),
      .in_offset        (2'd0),
      .out_weights      (weights_y),
      .out_remainder_two(remainder_two_y),
      .out_point        (point_y)
  );

  vmd_spread_weights u_weights_z (
      .clk              (clk),
      .advance          (advance),
      .in_fraction      (pos_reg[2*POS_W+:POS_W]),
      .in_size          (grid_reg[SPREAD_KZ_LSB+:SPREAD_K_W]),
      .in_offset        (2'd0),
      .out_weights      (weights_z),
      .out_remainder_two(remainder_two_z),
      .out_point        (point_z)
  );

  // ==========================================================================
  // Products
  // ==========================================================================
  // Weight of this plane
  wire [W_W-1:0] weight_x = weights_x[front_plane*W_W+:W_W];

  vmd_spread_prod u_prod (
      .clk               (clk),
      .advance           (advance),
      .in_magnitude      (front_magnitude),
      .in_negative       (front_negative),
      .in_weight_x       (weight_x),
      .in_weights_y      (weights_y),
      .in_remainder_two_y(remainder_two_y),
      .in_weights_z      (weights_z),
      .in_remainder_two_z(remainder_two_z),
      .out_values        (out_data)
  );

  // ==========================================================================
  // Index and last beside the products
  // ==========================================================================
  reg [BACK_W-1:0] back_reg[1:PROD_LAT];
  integer j;

  always @(posedge clk) begin
    if (advance) begin
      back_reg[1] <= {front_last, point_z, point_y, point_x};
      for (j = 2; j <= PROD_LAT; j = j + 1) begin
        back_reg[j] <= back_reg[j-1];
      end
    end
  end

  assign out_index = back_reg[PROD_LAT][SPREAD_INDEX_W-1:0];
  assign out_last  = back_reg[PROD_LAT][BACK_W-1];

endmodule
