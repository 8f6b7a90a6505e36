// ============================================================================
// vmd_spread_weights.v : spline weights and grid points of one axis
// ============================================================================

module vmd_spread_weights (
    clk,
    advance,
    in_fraction,
    in_size,
    out_explicit,
    out_remainder_two,
    out_first_point,
    out_weights,
    out_points
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire advance;
  input wire [POS_W-1:0] in_fraction;
  input wire [SPREAD_K_W-1:0] in_size;

  // Explicit weights W(3), middle, W(0) and the first point after six stages
  output wire [(SPREAD_ORDER-1)*SPREAD_WEIGHT_W-1:0] out_explicit;
  output wire out_remainder_two;
  output wire [SPREAD_IDX_W-1:0] out_first_point;

  // All four weights and points after seven stages
  output wire [SPREAD_ORDER*SPREAD_WEIGHT_W-1:0] out_weights;
  output wire [SPREAD_ORDER*SPREAD_IDX_W-1:0] out_points;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam T_W = SPREAD_T_W;
  localparam W_W = SPREAD_WEIGHT_W;
  localparam ORDER = SPREAD_ORDER;
  localparam POINTS_W = ORDER * SPREAD_IDX_W;
  localparam HALF_W = POS_W / 2;
  localparam SCALED_W = SPREAD_IDX_W + HALF_W;
  localparam START_W = SPREAD_K_W;
  localparam SQUARE_W = 2 * T_W;
  localparam CUBE_W = 2 * T_W;
  localparam MIDDLE_W = CUBE_W + 1;
  localparam OUTER_W = T_W + 1;
  localparam SIXTH_W = 2 * T_W;
  localparam SIXTH_SHIFT = 18;
  localparam MIDDLE_SHIFT = 17;

  // Division constants
  localparam [MIDDLE_W-1:0] MIDDLE_BIAS_HIGH = 33'h0_5556_5555;
  localparam [T_W-1:0] MIDDLE_BIAS_LOW = 16'h5555;
  localparam [T_W-1:0] SIXTH = 16'd43691;
  localparam [SIXTH_W-1:0] SIXTH_ROUND = 3 * SIXTH;

  // Fixed operands
  localparam [W_W-1:0] ZERO_WEIGHT = {W_W{1'b0}};
  localparam integer START_BACK = 3;
  localparam [T_W-1:0] NEGATE_TWO = 2;

  // ==========================================================================
  // Scaled fraction
  // ==========================================================================
  // K is at most 512, so each product of K and a 16-bit half fits 25 bits.
  wire [  SCALED_W-1:0] size_wide = {{(SCALED_W - SPREAD_K_W) {1'b0}}, in_size};

  reg  [  SCALED_W-1:0] scaled_high_reg;
  // Low bits dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  SCALED_W-1:0] scaled_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [SPREAD_K_W-1:0] size_a_reg;

  always @(posedge clk) begin
    if (advance) begin
      scaled_high_reg <= size_wide * {{(SCALED_W - HALF_W) {1'b0}}, in_fraction[POS_W-1:HALF_W]};
      scaled_low_reg  <= size_wide * {{(SCALED_W - HALF_W) {1'b0}}, in_fraction[HALF_W-1:0]};
      size_a_reg      <= in_size;
    end
  end

  // ==========================================================================
  // Grid index and spline argument
  // ==========================================================================
  // A = -T mod 2^16 comes from the same two addends as T, so it is ready in
  // the same cycle. It reads 0 for T = 0, where A is 2^16.
  wire [SCALED_W-1:0] scaled_carry = scaled_low_reg >> HALF_W;
  wire [SCALED_W-1:0] u_high = scaled_high_reg + scaled_carry;
  wire [T_W-1:0] a_value = ~scaled_high_reg[T_W-1:0] + ~scaled_carry[T_W-1:0] + NEGATE_TWO;

  reg [T_W-1:0] t_reg;
  reg [T_W-1:0] a_reg;
  reg [SPREAD_IDX_W-1:0] index_reg;
  reg [SPREAD_K_W-1:0] size_b_reg;

  always @(posedge clk) begin
    if (advance) begin
      t_reg      <= u_high[T_W-1:0];
      a_reg      <= a_value;
      index_reg  <= u_high[SCALED_W-1:T_W];
      size_b_reg <= size_a_reg;
    end
  end

  // ==========================================================================
  // Squares
  // ==========================================================================
  reg [SQUARE_W-1:0] t_square_reg;
  reg [SQUARE_W-1:0] a_square_reg;
  reg [T_W-1:0] t_c_reg;
  reg [T_W-1:0] a_c_reg;
  reg [SPREAD_K_W-1:0] size_c_reg;

  always @(posedge clk) begin
    if (advance) begin
      t_square_reg <= t_reg * t_reg;
      a_square_reg <= a_reg * a_reg;
      t_c_reg      <= t_reg;
      a_c_reg      <= a_reg;
      size_c_reg   <= size_b_reg;
    end
  end

  // ==========================================================================
  // Points
  // ==========================================================================
  // Point n is g - 3 + n modulo K. Below zero its start lies from -3 to -1
  // and wraps to at most 511.
  wire [POINTS_W-1:0] points_c;

  genvar p;
  generate
    for (p = 0; p < ORDER; p = p + 1) begin : g_point
      localparam integer SHIFT = p - START_BACK;

      reg  [START_W-1:0] start_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [START_W-1:0] wrapped = start_reg + size_c_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (advance) begin
          start_reg <= {1'b0, index_reg} + SHIFT[START_W-1:0];
        end
      end

      assign points_c[p*SPREAD_IDX_W+:SPREAD_IDX_W] = start_reg[START_W-1] ?
          wrapped[SPREAD_IDX_W-1:0] : start_reg[SPREAD_IDX_W-1:0];
    end
  endgenerate

  // ==========================================================================
  // Cube partial products
  // ==========================================================================
  // The middle weight takes s = T below one half and s = A (at most 2^15)
  // from one half up.
  wire upper_c = t_c_reg[T_W-1];

  reg [SQUARE_W-1:0] t_cube_high_reg;
  reg [SQUARE_W-1:0] t_cube_low_reg;
  reg [SQUARE_W-1:0] a_cube_high_reg;
  reg [SQUARE_W-1:0] a_cube_low_reg;
  reg [T_W-1:0] middle_base_d_reg;
  reg [SQUARE_W-1:0] middle_square_d_reg;
  reg t_zero_d_reg;
  reg upper_d_reg;
  reg [POINTS_W-1:0] points_d_reg;

  always @(posedge clk) begin
    if (advance) begin
      t_cube_high_reg <= t_square_reg[SQUARE_W-1:T_W] * t_c_reg;
      t_cube_low_reg <= t_square_reg[T_W-1:0] * t_c_reg;
      a_cube_high_reg <= a_square_reg[SQUARE_W-1:T_W] * a_c_reg;
      a_cube_low_reg <= a_square_reg[T_W-1:0] * a_c_reg;
      middle_base_d_reg <= upper_c ? a_c_reg : t_c_reg;
      middle_square_d_reg <= upper_c ? a_square_reg : t_square_reg;
      t_zero_d_reg <= (t_c_reg == {T_W{1'b0}});
      upper_d_reg <= upper_c;
      points_d_reg <= points_c;
    end
  end

  // ==========================================================================
  // Cubes
  // ==========================================================================
  // A cube is kept as bits 47:16 and a flag for the borrow that its bits 15:0
  // take from bit 16 of the middle weight's sum.
  reg [CUBE_W-1:0] t_cube_reg;
  reg [CUBE_W-1:0] a_cube_reg;
  reg t_borrow_reg;
  reg a_borrow_reg;
  reg [T_W-1:0] middle_base_e_reg;
  reg [SQUARE_W-1:0] middle_square_e_reg;
  reg t_zero_e_reg;
  reg upper_e_reg;
  reg [POINTS_W-1:0] points_e_reg;

  always @(posedge clk) begin
    if (advance) begin
      t_cube_reg          <= t_cube_high_reg + (t_cube_low_reg >> T_W);
      a_cube_reg          <= a_cube_high_reg + (a_cube_low_reg >> T_W);
      t_borrow_reg        <= (t_cube_low_reg[T_W-1:0] > MIDDLE_BIAS_LOW);
      a_borrow_reg        <= (a_cube_low_reg[T_W-1:0] > MIDDLE_BIAS_LOW);
      middle_base_e_reg   <= middle_base_d_reg;
      middle_square_e_reg <= middle_square_d_reg;
      t_zero_e_reg        <= t_zero_d_reg;
      upper_e_reg         <= upper_d_reg;
      points_e_reg        <= points_d_reg;
    end
  end

  // ==========================================================================
  // Explicit weights
  // ==========================================================================
  // W(3) and W(0) are floor((x + 3) / 6) with x = cube >> 32, which rounds
  // to nearest. The multiply by ceil(2^18 / 6) and shift by 18 is exact for
  // every x below 2^17, and x reaches 2^16 only for A = 2^16, carried as the
  // T = 0 flag in bit 16.
  wire [OUTER_W-1:0] outer_t = {1'b0, t_cube_reg[CUBE_W-1:T_W]};
  wire [OUTER_W-1:0] outer_a = {t_zero_e_reg, a_cube_reg[CUBE_W-1:T_W]};

  // Quotients from bit 18 up
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIXTH_W-1:0] sixth_t = outer_t * SIXTH + SIXTH_ROUND;
  wire [SIXTH_W-1:0] sixth_a = outer_a * SIXTH + SIXTH_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  // The middle weight is floor((M(s) + 3 x 2^32) / (6 x 2^32)), which equals
  // (Y + 2^32 + floor(2^48 / 3)) >> 33 with Y = s 2^32 + s^2 2^16 - s^3, here
  // taken from bit 16 up. The four addends are reduced in carry-save form
  // ahead of one carry chain.
  wire [CUBE_W-1:0] middle_cube = upper_e_reg ? a_cube_reg : t_cube_reg;
  wire middle_borrow = upper_e_reg ? a_borrow_reg : t_borrow_reg;
  wire [MIDDLE_W-1:0] term_base = {1'b0, middle_base_e_reg, {T_W{1'b0}}};
  wire [MIDDLE_W-1:0] term_square = {1'b0, middle_square_e_reg};
  wire [MIDDLE_W-1:0] term_cube = ~{1'b0, middle_cube};
  wire [MIDDLE_W-1:0] save_sum = term_base ^ term_square ^ term_cube;
  wire [MIDDLE_W-1:0] save_carry = {
    (term_base[MIDDLE_W-2:0] & term_square[MIDDLE_W-2:0]) |
        (term_base[MIDDLE_W-2:0] & term_cube[MIDDLE_W-2:0]) |
        (term_square[MIDDLE_W-2:0] & term_cube[MIDDLE_W-2:0]),
    1'b0
  };
  wire [MIDDLE_W-1:0] final_sum = save_sum ^ save_carry ^ MIDDLE_BIAS_HIGH;
  wire [MIDDLE_W-1:0] final_carry = {
    (save_sum[MIDDLE_W-2:0] & save_carry[MIDDLE_W-2:0]) |
        (save_sum[MIDDLE_W-2:0] & MIDDLE_BIAS_HIGH[MIDDLE_W-2:0]) |
        (save_carry[MIDDLE_W-2:0] & MIDDLE_BIAS_HIGH[MIDDLE_W-2:0]),
    1'b0
  };
  // Sum bits 32:17 kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MIDDLE_W-1:0] middle_sum = final_sum + final_carry + {{(MIDDLE_W - 1) {1'b0}}, !middle_borrow};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [W_W-1:0] weight_outer_t_reg;
  reg [W_W-1:0] weight_outer_a_reg;
  reg [W_W-1:0] weight_middle_reg;
  reg upper_f_reg;
  reg [POINTS_W-1:0] points_f_reg;

  always @(posedge clk) begin
    if (advance) begin
      weight_outer_t_reg <= {
        {(W_W - SIXTH_W + SIXTH_SHIFT) {1'b0}}, sixth_t[SIXTH_W-1:SIXTH_SHIFT]
      };
      weight_outer_a_reg <= {
        {(W_W - SIXTH_W + SIXTH_SHIFT) {1'b0}}, sixth_a[SIXTH_W-1:SIXTH_SHIFT]
      };
      weight_middle_reg <= middle_sum[MIDDLE_W-1:MIDDLE_SHIFT];
      upper_f_reg <= upper_e_reg;
      points_f_reg <= points_e_reg;
    end
  end

  // ==========================================================================
  // Remainder weight
  // ==========================================================================
  // 2^16 minus the others, modulo 2^16
  wire [W_W-1:0] weight_remainder;

  vmd_spread_remainder #(
      .WIDTH(W_W)
  ) u_remainder (
      .whole (ZERO_WEIGHT),
      .part_0(weight_outer_a_reg),
      .part_1(weight_middle_reg),
      .part_2(weight_outer_t_reg),
      .negate(1'b0),
      .value (weight_remainder)
  );

  reg [ORDER*W_W-1:0] weights_reg;
  reg [ POINTS_W-1:0] points_reg;

  always @(posedge clk) begin
    if (advance) begin
      weights_reg <= {
        weight_outer_t_reg,
        upper_f_reg ? weight_remainder : weight_middle_reg,
        upper_f_reg ? weight_middle_reg : weight_remainder,
        weight_outer_a_reg
      };
      points_reg <= points_f_reg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign out_explicit      = {weight_outer_t_reg, weight_middle_reg, weight_outer_a_reg};
  assign out_remainder_two = upper_f_reg;
  assign out_first_point   = points_f_reg[0+:SPREAD_IDX_W];
  assign out_weights       = weights_reg;
  assign out_points        = points_reg;

endmodule
