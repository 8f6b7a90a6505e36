// ============================================================================
// vmd_pipe_geom.v : pair vector, r-squared and segment index
// ============================================================================

// Inputs are taken in the cycle they are presented and the results appear
// GEOM_LAT cycles later. The module holds data only, so it has no reset.
module vmd_pipe_geom (
    clk,
    pos_i,
    pos_j,
    box,
    tilt,
    cutoff2,
    floor2,
    top,
    in_cutoff,
    clamp,
    seg,
    frac,
    distance,
    sign
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire [3*POS_W-1:0] pos_i;
  input wire [3*POS_W-1:0] pos_j;
  input wire [3*POS_W-1:0] box;
  input wire [3*POS_W-1:0] tilt;
  input wire [R2_W-1:0] cutoff2;
  input wire [R2_W-1:0] floor2;
  input wire [RUN_TOP_W-1:0] top;
  output wire in_cutoff;
  output wire clamp;
  output wire [SEG_IDX_W-1:0] seg;
  output wire [HORNER_T_W-1:0] frac;
  output wire [3*DIST_LIMIT_LOG2-1:0] distance;
  output wire [2:0] sign;

  // Cycles of the b shift and the distance registers. The squares,
  // r-squared sum, compares and index take the rest of GEOM_LAT.
  localparam SHIFT_LAT = 7;
  localparam IMAGE_LAT = SHIFT_LAT + 2;

  localparam D_W = DIST_LIMIT_LOG2;
  localparam LZ_W = 6;
  localparam S = 32;
  localparam TERMS = 6;
  localparam ROUND_W = 3;
  localparam TERM_W = POS_W + 1;
  localparam SUM_W = POS_W + 2;
  localparam IMAGE_W = POS_W + 3;
  localparam MAG_W = IMAGE_W - 2;
  localparam TOP_W = IMAGE_W - S;

  // Fraction axis of each product term: x ax, y by, z cz, y bx, z cx, z cy
  function integer term_axis(input integer index);
    begin
      case (index)
        0:       term_axis = 0;
        1, 3:    term_axis = 1;
        default: term_axis = 2;
      endcase
    end
  endfunction

  // Leading zeros of a 32-bit word, 32 for zero
  function [LZ_W-1:0] leading_zeros(input [R2_W-1:0] value);
    integer bit_index;
    reg     found;
    begin
      leading_zeros = R2_W[LZ_W-1:0];
      found         = 1'b0;
      for (bit_index = R2_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = R2_W[LZ_W-1:0] - 1'b1 - bit_index[LZ_W-1:0];
          found         = 1'b1;
        end
      end
    end
  endfunction

  // Sums wider than 32 bits add a 32-bit slice and choose the top bits by its
  // carry, as the lane sums do.
  function [SUM_W-1:0] add_sum(input [SUM_W-1:0] lhs, input [SUM_W-1:0] rhs, input carry_in);
    reg [S:0] low;
    reg [SUM_W-S-1:0] high;
    begin
      low = {1'b0, lhs[S-1:0]} + {1'b0, rhs[S-1:0]} + {{S{1'b0}}, carry_in};
      high = lhs[SUM_W-1:S] + rhs[SUM_W-1:S];
      add_sum = {high + {{(SUM_W - S - 1) {1'b0}}, low[S]}, low[S-1:0]};
    end
  endfunction

  function [IMAGE_W-1:0] add_image(input [IMAGE_W-1:0] lhs, input [IMAGE_W-1:0] rhs,
                                   input carry_in);
    reg [S:0] low;
    reg [TOP_W-1:0] high;
    begin
      low = {1'b0, lhs[S-1:0]} + {1'b0, rhs[S-1:0]} + {{S{1'b0}}, carry_in};
      high = lhs[IMAGE_W-1:S] + rhs[IMAGE_W-1:S];
      add_image = {high + {{(TOP_W - 1) {1'b0}}, low[S]}, low[S-1:0]};
    end
  endfunction

  // Sign of a + b, the strict compares of the shifts
  function below_zero(input [IMAGE_W-1:0] lhs, input [IMAGE_W-1:0] rhs);
    reg [IMAGE_W-1:0] total;
    begin
      total      = add_image(lhs, rhs, 1'b0);
      below_zero = total[IMAGE_W-1];
    end
  endfunction

  // ==========================================================================
  // Run fields carried to the compare and index stages
  // ==========================================================================
  reg  [     R2_W-1:0] cutoff2_reg;
  reg  [     R2_W-1:0] floor2_reg;
  reg  [RUN_TOP_W-1:0] top_reg;
  reg  [     LZ_W-1:0] floor_lz_reg;
  reg  [RUN_TOP_W-1:0] top_next_reg;
  wire [     R2_W-1:0] cutoff2_cmp;
  wire [     R2_W-1:0] floor2_cmp;
  wire [     R2_W-1:0] floor2_idx;
  wire [     LZ_W-1:0] floor_lz_idx;
  wire [RUN_TOP_W-1:0] top_idx;

  always @(posedge clk) begin
    cutoff2_reg  <= cutoff2;
    floor2_reg   <= floor2;
    top_reg      <= top;
    floor_lz_reg <= leading_zeros(floor2_reg);
    top_next_reg <= top_reg;
  end

  // From the first cycle to the compare
  vmd_pipe_delay #(
      .WIDTH (2 * R2_W),
      .STAGES(GEOM_LAT - 3)
  ) u_cmp_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({cutoff2_reg, floor2_reg}),
      .out_data({cutoff2_cmp, floor2_cmp})
  );

  // Copies for the index
  reg [R2_W-1:0] floor2_idx_reg;
  always @(posedge clk) begin
    floor2_idx_reg <= floor2_cmp;
  end
  assign floor2_idx = floor2_idx_reg;

  vmd_pipe_delay #(
      .WIDTH (LZ_W + RUN_TOP_W),
      .STAGES(GEOM_LAT - 3)
  ) u_idx_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({floor_lz_reg, top_next_reg}),
      .out_data({floor_lz_idx, top_idx})
  );

  // Box values for the shifts: by and bx at the b shift, ax one cycle later
  wire [POS_W-1:0] shift_ax;
  wire [POS_W-1:0] shift_by;
  wire [POS_W-1:0] shift_bx;
  wire [POS_W-1:0] shift_ax_early;

  vmd_pipe_delay #(
      .WIDTH (3 * POS_W),
      .STAGES(SHIFT_LAT - 1)
  ) u_shift_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({box[0*POS_W+:POS_W], box[1*POS_W+:POS_W], tilt[0*POS_W+:POS_W]}),
      .out_data({shift_ax_early, shift_by, shift_bx})
  );

  reg [POS_W-1:0] shift_ax_reg;
  always @(posedge clk) begin
    shift_ax_reg <= shift_ax_early;
  end
  assign shift_ax = shift_ax_reg;

  // ==========================================================================
  // Modular difference
  // ==========================================================================
  wire [3*POS_W-1:0] diff;

  genvar a;
  generate
    for (a = 0; a < 3; a = a + 1) begin : g_diff
      reg [POS_W-1:0] diff_reg;
      always @(posedge clk) begin
        diff_reg <= pos_i[a*POS_W+:POS_W] - pos_j[a*POS_W+:POS_W];
      end
      assign diff[a*POS_W+:POS_W] = diff_reg;
    end
  endgenerate

  // ==========================================================================
  // Product terms T = floor(m x |R| / 2^31), signed after rounding
  // ==========================================================================
  wire [ TERMS*POS_W-1:0] operand = {tilt, box};
  wire [TERMS*TERM_W-1:0] term;

  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_term
      localparam AXIS = term_axis(t);

      // Register magnitude. The off-diagonal registers are signed, and -2^31
      // has the magnitude 2^31.
      wire [POS_W-1:0] value = operand[t*POS_W+:POS_W];
      wire value_neg = (t >= 3) && value[POS_W-1];
      reg [POS_W-1:0] mag_reg;
      reg mag_neg_reg;
      always @(posedge clk) begin
        mag_reg     <= (value ^ {POS_W{value_neg}}) + {{(POS_W - 1) {1'b0}}, value_neg};
        mag_neg_reg <= value_neg;
      end

      // Partial products on the one's complement of a negative difference.
      // The missing +1 comes back as one register magnitude in the low
      // column. The complement is below 2^31, so its upper half has 15 bits.
      wire [POS_W-1:0] u = diff[AXIS*POS_W+:POS_W];
      wire g = u[POS_W-1];
      wire [POS_W-2:0] ones = u[POS_W-2:0] ^ {(POS_W - 1) {g}};
      reg [30:0] prod_hh_reg;
      reg [30:0] prod_hl_reg;
      reg [31:0] prod_lh_reg;
      reg [31:0] prod_ll_reg;
      reg [POS_W-1:0] corr_reg;
      reg neg_a_reg;
      always @(posedge clk) begin
        prod_hh_reg <= ones[30:16] * mag_reg[31:16];
        prod_hl_reg <= ones[30:16] * mag_reg[15:0];
        prod_lh_reg <= ones[15:0] * mag_reg[31:16];
        prod_ll_reg <= ones[15:0] * mag_reg[15:0];
        corr_reg    <= g ? mag_reg : {POS_W{1'b0}};
        neg_a_reg   <= g ^ mag_neg_reg;
      end

      // Column sums
      /* verilator lint_off UNUSEDSIGNAL */
      reg [32:0] col_low_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [32:0] col_mid_reg;
      reg [30:0] col_high_reg;
      reg        neg_b_reg;
      always @(posedge clk) begin
        col_low_reg  <= {1'b0, prod_ll_reg} + {1'b0, corr_reg};
        col_mid_reg  <= {2'b00, prod_hl_reg} + {1'b0, prod_lh_reg};
        col_high_reg <= prod_hh_reg;
        neg_b_reg    <= neg_a_reg;
      end

      // Bits 31 and up of the product: the upper word, and the rounding term
      // of up to 4 from the bits below 2^31. The low 16 bits of the low column
      // cannot carry into bit 31.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [17:0] round_sum = {1'b0, col_low_reg[32:16]} + {3'd0, col_mid_reg[14:0]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROUND_W-1:0] round = round_sum[17:15];
      reg [POS_W-1:0] upper_reg;
      reg [ROUND_W:0] round_reg;
      reg neg_c_reg;
      always @(posedge clk) begin
        upper_reg <= {col_high_reg, 1'b0} + {14'd0, col_mid_reg[32:15]};
        round_reg <= neg_b_reg ? 4'd1 - {1'b0, round} : {1'b0, round};
        neg_c_reg <= neg_b_reg;
      end

      // Signed term in half units. A negative term is ~upper + (1 - round),
      // so the sign is applied without a second add.
      wire [S:0] term_low = {1'b0, upper_reg ^ {S{neg_c_reg}}} +
          {1'b0, {(S - ROUND_W - 1) {round_reg[ROUND_W]}}, round_reg};
      reg [TERM_W-1:0] term_reg;
      always @(posedge clk) begin
        term_reg <= {neg_c_reg ^ round_reg[ROUND_W] ^ term_low[S], term_low[S-1:0]};
      end

      assign term[t*TERM_W+:TERM_W] = term_reg;
    end
  endgenerate

  // ==========================================================================
  // Sums x0, y0 and z0
  // ==========================================================================
  wire [TERM_W-1:0] term_x_ax = term[0*TERM_W+:TERM_W];
  wire [TERM_W-1:0] term_y_by = term[1*TERM_W+:TERM_W];
  wire [TERM_W-1:0] term_z_cz = term[2*TERM_W+:TERM_W];
  wire [TERM_W-1:0] term_y_bx = term[3*TERM_W+:TERM_W];
  wire [TERM_W-1:0] term_z_cx = term[4*TERM_W+:TERM_W];
  wire [TERM_W-1:0] term_z_cy = term[5*TERM_W+:TERM_W];

  wire [ SUM_W-1:0] sum_a = {term_x_ax[TERM_W-1], term_x_ax};
  wire [ SUM_W-1:0] sum_b = {term_y_bx[TERM_W-1], term_y_bx};
  wire [ SUM_W-1:0] sum_c = {term_z_cx[TERM_W-1], term_z_cx};

  // x0 from carry-save form
  wire [ SUM_W-1:0] x0_save = sum_a ^ sum_b ^ sum_c;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SUM_W-1:0] x0_carry = (sum_a & sum_b) | (sum_a & sum_c) | (sum_b & sum_c);
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ SUM_W-1:0] x0_reg;
  reg  [ SUM_W-1:0] y0_reg;
  reg  [TERM_W-1:0] z0_reg;
  always @(posedge clk) begin
    x0_reg <= add_sum(x0_save, {x0_carry[SUM_W-2:0], 1'b0}, 1'b0);
    y0_reg <= add_sum({term_y_by[TERM_W-1], term_y_by}, {term_z_cy[TERM_W-1], term_z_cy}, 1'b0);
    z0_reg <= term_z_cz;
  end

  // ==========================================================================
  // Shift along b
  // ==========================================================================
  // Both compares and both shifted values of y and x are formed beside each
  // other and the next cycle selects.
  wire [IMAGE_W-1:0] y0_wide = {y0_reg[SUM_W-1], y0_reg};
  wire [IMAGE_W-1:0] x0_wide = {x0_reg[SUM_W-1], x0_reg};
  wire [IMAGE_W-1:0] by_wide = {{TOP_W{1'b0}}, shift_by};
  wire [  SUM_W-1:0] by_twice = {1'b0, shift_by, 1'b0};
  wire [IMAGE_W-1:0] bx_twice = {{(TOP_W - 1) {shift_bx[POS_W-1]}}, shift_bx, 1'b0};

  reg                b_above_reg;
  reg                b_below_reg;
  reg  [  SUM_W-1:0] y0_next_reg;
  reg  [  SUM_W-1:0] y_down_reg;
  reg  [  SUM_W-1:0] y_up_reg;
  reg  [IMAGE_W-1:0] x0_next_reg;
  reg  [IMAGE_W-1:0] x_down_reg;
  reg  [IMAGE_W-1:0] x_up_reg;
  reg  [ TERM_W-1:0] z0_b_reg;
  always @(posedge clk) begin
    b_above_reg <= !below_zero(y0_wide, ~by_wide);
    b_below_reg <= below_zero(y0_wide, by_wide);
    y0_next_reg <= y0_reg;
    y_down_reg  <= add_sum(y0_reg, ~by_twice, 1'b1);
    y_up_reg    <= add_sum(y0_reg, by_twice, 1'b0);
    x0_next_reg <= x0_wide;
    x_down_reg  <= add_image(x0_wide, ~bx_twice, 1'b1);
    x_up_reg    <= add_image(x0_wide, bx_twice, 1'b0);
    z0_b_reg    <= z0_reg;
  end

  // ==========================================================================
  // Shift along a
  // ==========================================================================
  wire [IMAGE_W-1:0] x1 = b_above_reg ? x_down_reg : b_below_reg ? x_up_reg : x0_next_reg;
  wire [  SUM_W-1:0] y1 = b_above_reg ? y_down_reg : b_below_reg ? y_up_reg : y0_next_reg;
  wire [IMAGE_W-1:0] ax_wide = {{TOP_W{1'b0}}, shift_ax};
  wire [IMAGE_W-1:0] ax_twice = {{(TOP_W - 1) {1'b0}}, shift_ax, 1'b0};

  reg                a_above_reg;
  reg                a_below_reg;
  reg  [IMAGE_W-1:0] x1_reg;
  reg  [IMAGE_W-1:0] x_left_reg;
  reg  [IMAGE_W-1:0] x_right_reg;
  reg  [  SUM_W-1:0] y1_reg;
  reg  [ TERM_W-1:0] z0_a_reg;
  always @(posedge clk) begin
    a_above_reg <= !below_zero(x1, ~ax_wide);
    a_below_reg <= below_zero(x1, ax_wide);
    x1_reg      <= x1;
    x_left_reg  <= add_image(x1, ~ax_twice, 1'b1);
    x_right_reg <= add_image(x1, ax_twice, 1'b0);
    y1_reg      <= y1;
    z0_a_reg    <= z0_b_reg;
  end

  wire [IMAGE_W-1:0] x2 = a_above_reg ? x_left_reg : a_below_reg ? x_right_reg : x1_reg;

  // ==========================================================================
  // Per axis: distance and square
  // ==========================================================================
  wire [3*IMAGE_W-1:0] image = {
    {(IMAGE_W - TERM_W) {z0_a_reg[TERM_W-1]}},
    z0_a_reg,
    {(IMAGE_W - SUM_W) {y1_reg[SUM_W-1]}},
    y1_reg,
    x2
  };

  wire [R2_W-1:0] square[0:2];
  wire [2:0] far_axis;
  wire [2:0] sign_early;
  wire [3*D_W-1:0] dist_early;

  generate
    for (a = 0; a < 3; a = a + 1) begin : g_axis

      // Distance truncated toward zero, 2^-24 nm. The magnitude is below 2^34.
      wire [IMAGE_W-1:0] value = image[a*IMAGE_W+:IMAGE_W];
      wire value_neg = value[IMAGE_W-1];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [IMAGE_W-1:0] value_mag = add_image(
          value ^ {IMAGE_W{value_neg}}, {IMAGE_W{1'b0}}, value_neg
      );
      /* verilator lint_on UNUSEDSIGNAL */
      reg [MAG_W-1:0] dist_reg;
      reg sign_reg;
      always @(posedge clk) begin
        dist_reg <= value_mag[MAG_W:1];
        sign_reg <= value_neg;
      end

      // Square partial products of the low 28 bits
      wire [11:0] dist_high = dist_reg[27:16];
      wire [15:0] dist_low = dist_reg[15:0];
      reg  [23:0] square_hh_reg;
      reg  [27:0] square_hl_reg;
      reg  [31:0] square_ll_reg;
      reg         far_reg;
      always @(posedge clk) begin
        square_hh_reg <= dist_high * dist_high;
        square_hl_reg <= dist_high * dist_low;
        square_ll_reg <= dist_low * dist_low;
        far_reg       <= |dist_reg[MAG_W-1:D_W];
      end

      // floor(d^2 / 2^24) is hh*2^8 + hl/2^7 + ll/2^24 plus the carry of the
      // fractions below 2^24.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [24:0] square_frac = {1'b0, square_hl_reg[6:0], 17'd0} + {1'b0, square_ll_reg[23:0]};
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [31:0] square_upper_reg;
      reg  [ 7:0] square_top_reg;
      reg         square_carry_reg;
      reg         far_next_reg;
      always @(posedge clk) begin
        square_upper_reg <= {square_hh_reg, 8'd0} + {11'd0, square_hl_reg[27:7]};
        square_top_reg   <= square_ll_reg[31:24];
        square_carry_reg <= square_frac[24];
        far_next_reg     <= far_reg;
      end

      reg [31:0] square_reg;
      reg        far_out_reg;
      always @(posedge clk) begin
        square_reg  <= square_upper_reg + {24'd0, square_top_reg} + {31'd0, square_carry_reg};
        far_out_reg <= far_next_reg;
      end

      assign square[a]              = square_reg;
      assign far_axis[a]            = far_out_reg;

      assign sign_early[a]          = sign_reg;
      assign dist_early[a*D_W+:D_W] = dist_reg[D_W-1:0];
    end
  endgenerate

  // ==========================================================================
  // r-squared sum
  // ==========================================================================
  reg [  R2_W:0] sum_xy_reg;
  reg [R2_W-1:0] square_z_reg;
  reg            far_xy_reg;
  always @(posedge clk) begin
    sum_xy_reg   <= {1'b0, square[0]} + {1'b0, square[1]};
    square_z_reg <= square[2];
    far_xy_reg   <= |far_axis;
  end

  reg [R2_W+1:0] sum_reg;
  reg            far_sum_reg;
  always @(posedge clk) begin
    sum_reg     <= {1'b0, sum_xy_reg} + {2'b00, square_z_reg};
    far_sum_reg <= far_xy_reg;
  end

  // ==========================================================================
  // Cutoff, floor and leading zeros
  // ==========================================================================
  // A saturated r2 of 2^32 - 1 is never below either register, so both compares
  // use the raw sum and are masked instead.
  wire            r2_sat = far_sum_reg || (|sum_reg[R2_W+1:R2_W]);
  wire [R2_W-1:0] r2_raw = sum_reg[R2_W-1:0];
  reg  [R2_W-1:0] r2_reg;
  reg             inside_reg;
  reg             below_reg;
  reg  [LZ_W-1:0] r2_lz_reg;
  always @(posedge clk) begin
    r2_reg     <= r2_sat ? {R2_W{1'b1}} : r2_raw;
    inside_reg <= !r2_sat && (r2_raw < cutoff2_cmp);
    below_reg  <= !r2_sat && (r2_raw < floor2_cmp);
    r2_lz_reg  <= r2_sat ? {LZ_W{1'b0}} : leading_zeros(r2_raw);
  end

  // ==========================================================================
  // Segment and Horner variable
  // ==========================================================================
  // The normalised word has its leading one at bit 31, then five bits of
  // segment within the octave and sixteen bits of fraction.
  wire [      R2_W-1:0] lookup = below_reg ? floor2_idx : r2_reg;
  wire [      LZ_W-1:0] lookup_lz = below_reg ? floor_lz_idx : r2_lz_reg;
  // The leading one, the dropped fraction bits and the octave above 7 are
  // not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      R2_W-1:0] lookup_norm = lookup << lookup_lz[4:0];
  wire [ RUN_TOP_W-1:0] octave = 6'd39 - lookup_lz - top_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   inside_out_reg;
  reg                   clamp_out_reg;
  reg  [ SEG_IDX_W-1:0] seg_reg;
  reg  [HORNER_T_W-1:0] frac_reg;
  always @(posedge clk) begin
    inside_out_reg <= inside_reg;
    clamp_out_reg  <= inside_reg && below_reg;
    seg_reg        <= {octave[2:0], lookup_norm[30:26]};
    frac_reg       <= lookup_norm[25:10];
  end

  // Sign and distance to the outputs
  vmd_pipe_delay #(
      .WIDTH (3 * D_W + 3),
      .STAGES(GEOM_LAT - IMAGE_LAT)
  ) u_dist_delay (
      .clk     (clk),
      .rst_n   (1'b1),
      .in_data ({dist_early, sign_early}),
      .out_data({distance, sign})
  );

  assign in_cutoff = inside_out_reg;
  assign clamp  = clamp_out_reg;
  assign seg    = seg_reg;
  assign frac   = frac_reg;

endmodule
