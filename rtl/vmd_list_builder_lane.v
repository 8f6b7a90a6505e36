// ============================================================================
// vmd_list_builder_lane.v : reduced-precision distance test of one lane
// ============================================================================

// The lane holds data only, so it has no reset. Its result appears FILT_LAT
// cycles after the pair.
module vmd_list_builder_lane (
    clk,
    pos_i,
    pos_j,
    norm,
    norm_neg,
    threshold,
    pass
);

  `include "vmd_defs.vh"

  localparam TERMS = 6;
  localparam PROD_W = 2 * FILT_W;
  localparam TERM_MAG_W = 2 * FILT_W - 1 - FILT_TERM_SHIFT;
  localparam SUM_W = 32;
  localparam HALF_SHIFT = FILT_W - 1 - FILT_TERM_SHIFT;
  localparam FULL_SHIFT = HALF_SHIFT + 1;
  localparam SQUARE_W = 2 * FILT_W - FILT_R2_SHIFT;
  localparam SAT_LSB = FILT_DIST_SHIFT + FILT_W;

  input wire clk;
  input wire [3*POS_W-1:0] pos_i;
  input wire [3*POS_W-1:0] pos_j;
  input wire [TERMS*FILT_W-1:0] norm;
  input wire [TERMS-1:0] norm_neg;
  input wire [R2_W-1:0] threshold;
  output wire pass;

  // Fraction axis of each term: x ax, y by, z cz, y bx, z cx, z cy
  function integer term_axis(input integer index);
    begin
      case (index)
        0:       term_axis = 0;
        1, 3:    term_axis = 1;
        default: term_axis = 2;
      endcase
    end
  endfunction

  // Sum of three signed terms held as one's complement and a negate bit each.
  // The negate bits fill the free low bits of the two carry rows, so the
  // whole sum costs two carry-save rows and one add.
  function [SUM_W-1:0] add_terms(input [SUM_W-1:0] term_a, input [SUM_W-1:0] term_b,
                                 input [SUM_W-1:0] term_c, input neg_a, input neg_b, input neg_c);
    reg [SUM_W-1:0] save_1;
    reg [SUM_W-1:0] carry_1;
    reg [SUM_W-1:0] extra;
    reg [SUM_W-1:0] save_2;
    reg [SUM_W-1:0] carry_2;
    begin
      save_1 = term_a ^ term_b ^ term_c;
      carry_1 = (term_a & term_b) | (term_a & term_c) | (term_b & term_c);
      carry_1 = {carry_1[SUM_W-2:0], neg_a};
      extra = {{(SUM_W - 1) {1'b0}}, neg_b};
      save_2 = save_1 ^ carry_1 ^ extra;
      carry_2 = (save_1 & carry_1) | (save_1 & extra) | (carry_1 & extra);
      carry_2 = {carry_2[SUM_W-2:0], neg_c};
      add_terms = save_2 + carry_2;
    end
  endfunction

  // Distance of one component, saturated to 16 bits
  function [FILT_W-1:0] distance(input [SUM_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W-1:0] magnitude;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      magnitude = value[SUM_W-1] ? -value : value;
      distance  = (|magnitude[SUM_W-1:SAT_LSB]) ? {FILT_W{1'b1}} :
          magnitude[FILT_DIST_SHIFT+:FILT_W];
    end
  endfunction

  // ==========================================================================
  // Box values
  // ==========================================================================
  // The lane keeps its own copy of the box values, which change only after
  // start, so that their fan-out to the multipliers stays inside the lane.
  reg [TERMS*FILT_W-1:0] box_reg;
  reg [       TERMS-1:0] box_neg_reg;
  always @(posedge clk) begin
    box_reg     <= norm;
    box_neg_reg <= norm_neg;
  end

  wire [FILT_W-1:0] norm_ax = box_reg[0*FILT_W+:FILT_W];
  wire [FILT_W-1:0] norm_by = box_reg[1*FILT_W+:FILT_W];
  wire [FILT_W-1:0] norm_bx = box_reg[3*FILT_W+:FILT_W];
  wire bx_neg = box_neg_reg[3];

  wire [SUM_W-1:0] half_b = {{(SUM_W - FILT_W - HALF_SHIFT) {1'b0}}, norm_by, {HALF_SHIFT{1'b0}}};
  wire [SUM_W-1:0] full_b = {{(SUM_W - FILT_W - FULL_SHIFT) {1'b0}}, norm_by, {FULL_SHIFT{1'b0}}};
  wire [SUM_W-1:0] tilt_b = {{(SUM_W - FILT_W - FULL_SHIFT) {1'b0}}, norm_bx, {FULL_SHIFT{1'b0}}};
  wire [SUM_W-1:0] half_a = {{(SUM_W - FILT_W - HALF_SHIFT) {1'b0}}, norm_ax, {HALF_SHIFT{1'b0}}};
  wire [SUM_W-1:0] full_a = {{(SUM_W - FILT_W - FULL_SHIFT) {1'b0}}, norm_ax, {FULL_SHIFT{1'b0}}};

  // ==========================================================================
  // Modular difference and its upper half
  // ==========================================================================
  // Both differences are formed, and the sign of the forward one picks the
  // magnitude. The backward one is 2^32 - u whenever u is negative.
  wire [3*FILT_W-1:0] diff_mag;
  wire [2:0] diff_neg;

  genvar a;
  generate
    for (a = 0; a < 3; a = a + 1) begin : g_diff
      wire [ POS_W-1:0] forward = pos_i[a*POS_W+:POS_W] - pos_j[a*POS_W+:POS_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ POS_W-1:0] backward = pos_j[a*POS_W+:POS_W] - pos_i[a*POS_W+:POS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [FILT_W-1:0] mag_reg;
      reg               neg_reg;
      always @(posedge clk) begin
        mag_reg <= forward[POS_W-1] ? backward[POS_W-1-:FILT_W] : forward[POS_W-1-:FILT_W];
        neg_reg <= forward[POS_W-1];
      end
      assign diff_mag[a*FILT_W+:FILT_W] = mag_reg;
      assign diff_neg[a]                = neg_reg;
    end
  endgenerate

  // ==========================================================================
  // Product terms
  // ==========================================================================
  // The magnitude is at most 2^15, so the product stays below 2^31.
  wire [TERMS*SUM_W-1:0] term;
  wire [      TERMS-1:0] term_neg;

  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_term
      localparam AXIS = term_axis(t);

      /* verilator lint_off UNUSEDSIGNAL */
      wire [    PROD_W-1:0] product = diff_mag[AXIS*FILT_W+:FILT_W] * box_reg[t*FILT_W+:FILT_W];
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [TERM_MAG_W-1:0] mag_reg;
      reg                   neg_reg;
      always @(posedge clk) begin
        mag_reg <= product[FILT_TERM_SHIFT+:TERM_MAG_W];
        neg_reg <= diff_neg[AXIS] ^ box_neg_reg[t];
      end

      // One's complement of a negative term, the +1 goes into the sum
      assign term[t*SUM_W+:SUM_W] = {{(SUM_W - TERM_MAG_W) {1'b0}}, mag_reg} ^ {SUM_W{neg_reg}};
      assign term_neg[t] = neg_reg;
    end
  endgenerate

  // ==========================================================================
  // Sums x0, y0 and z0
  // ==========================================================================
  wire [SUM_W-1:0] term_x_ax = term[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] term_y_by = term[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] term_z_cz = term[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] term_y_bx = term[3*SUM_W+:SUM_W];
  wire [SUM_W-1:0] term_z_cx = term[4*SUM_W+:SUM_W];
  wire [SUM_W-1:0] term_z_cy = term[5*SUM_W+:SUM_W];

  reg  [SUM_W-1:0] x0_reg;
  reg  [SUM_W-1:0] y0_reg;
  reg  [SUM_W-1:0] z0_reg;
  always @(posedge clk) begin
    x0_reg <= add_terms(term_x_ax, term_y_bx, term_z_cx, term_neg[0], term_neg[3], term_neg[4]);
    y0_reg <= add_terms(term_y_by, term_z_cy, {SUM_W{1'b0}}, term_neg[1], term_neg[5], 1'b0);
    z0_reg <= add_terms(term_z_cz, {SUM_W{1'b0}}, {SUM_W{1'b0}}, term_neg[2], 1'b0, 1'b0);
  end

  // ==========================================================================
  // Shift along b
  // ==========================================================================
  // Both compares and both shifted values of y and x are formed beside each
  // other and the next cycle selects. The x values add and subtract the
  // magnitude of bx, and the sign of bx picks between them.
  wire [SUM_W-1:0] b_above_diff = half_b - y0_reg;
  wire [SUM_W-1:0] b_below_sum = y0_reg + half_b;

  reg              b_above_reg;
  reg              b_below_reg;
  reg  [SUM_W-1:0] y0_b_reg;
  reg  [SUM_W-1:0] y_down_reg;
  reg  [SUM_W-1:0] y_up_reg;
  reg  [SUM_W-1:0] x0_b_reg;
  reg  [SUM_W-1:0] x_minus_reg;
  reg  [SUM_W-1:0] x_plus_reg;
  reg  [SUM_W-1:0] z0_b_reg;
  always @(posedge clk) begin
    b_above_reg <= b_above_diff[SUM_W-1];
    b_below_reg <= b_below_sum[SUM_W-1];
    y0_b_reg    <= y0_reg;
    y_down_reg  <= y0_reg - full_b;
    y_up_reg    <= y0_reg + full_b;
    x0_b_reg    <= x0_reg;
    x_minus_reg <= x0_reg - tilt_b;
    x_plus_reg  <= x0_reg + tilt_b;
    z0_b_reg    <= z0_reg;
  end

  // ==========================================================================
  // Shift along a
  // ==========================================================================
  wire             take_minus = (b_above_reg && !bx_neg) || (b_below_reg && bx_neg);
  wire             take_plus = (b_above_reg && bx_neg) || (b_below_reg && !bx_neg);
  wire [SUM_W-1:0] x1 = take_minus ? x_minus_reg : take_plus ? x_plus_reg : x0_b_reg;
  wire [SUM_W-1:0] y1 = b_above_reg ? y_down_reg : b_below_reg ? y_up_reg : y0_b_reg;
  wire [SUM_W-1:0] a_above_diff = half_a - x1;
  wire [SUM_W-1:0] a_below_sum = x1 + half_a;

  reg              a_above_reg;
  reg              a_below_reg;
  reg  [SUM_W-1:0] x1_reg;
  reg  [SUM_W-1:0] x_left_reg;
  reg  [SUM_W-1:0] x_right_reg;
  reg  [SUM_W-1:0] y1_reg;
  reg  [SUM_W-1:0] z0_a_reg;
  always @(posedge clk) begin
    a_above_reg <= a_above_diff[SUM_W-1];
    a_below_reg <= a_below_sum[SUM_W-1];
    x1_reg      <= x1;
    x_left_reg  <= x1 - full_a;
    x_right_reg <= x1 + full_a;
    y1_reg      <= y1;
    z0_a_reg    <= z0_b_reg;
  end

  // ==========================================================================
  // Distances and squares
  // ==========================================================================
  wire [ SUM_W-1:0] x2 = a_above_reg ? x_left_reg : a_below_reg ? x_right_reg : x1_reg;

  reg  [FILT_W-1:0] dist_x_reg;
  reg  [FILT_W-1:0] dist_y_reg;
  reg  [FILT_W-1:0] dist_z_reg;
  always @(posedge clk) begin
    dist_x_reg <= distance(x2);
    dist_y_reg <= distance(y1_reg);
    dist_z_reg <= distance(z0_a_reg);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PROD_W-1:0] square_x = dist_x_reg * dist_x_reg;
  wire [  PROD_W-1:0] square_y = dist_y_reg * dist_y_reg;
  wire [  PROD_W-1:0] square_z = dist_z_reg * dist_z_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [SQUARE_W-1:0] square_x_reg;
  reg  [SQUARE_W-1:0] square_y_reg;
  reg  [SQUARE_W-1:0] square_z_reg;
  always @(posedge clk) begin
    square_x_reg <= square_x[FILT_R2_SHIFT+:SQUARE_W];
    square_y_reg <= square_y[FILT_R2_SHIFT+:SQUARE_W];
    square_z_reg <= square_z[FILT_R2_SHIFT+:SQUARE_W];
  end

  // ==========================================================================
  // r-squared and threshold
  // ==========================================================================
  // Each square is below 2^30, so the sum fits 32 bits.
  wire [R2_W-1:0] square_x_wide = {{(R2_W - SQUARE_W) {1'b0}}, square_x_reg};
  wire [R2_W-1:0] square_y_wide = {{(R2_W - SQUARE_W) {1'b0}}, square_y_reg};
  wire [R2_W-1:0] square_z_wide = {{(R2_W - SQUARE_W) {1'b0}}, square_z_reg};
  wire [R2_W-1:0] r2_save = square_x_wide ^ square_y_wide ^ square_z_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [R2_W-1:0] r2_carry = (square_x_wide & square_y_wide) | (square_x_wide & square_z_wide) |
      (square_y_wide & square_z_wide);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [R2_W-1:0] r2_reg;
  always @(posedge clk) begin
    r2_reg <= r2_save + {r2_carry[R2_W-2:0], 1'b0};
  end

  reg pass_reg;
  always @(posedge clk) begin
    pass_reg <= r2_reg < threshold;
  end

  assign pass = pass_reg;

endmodule
