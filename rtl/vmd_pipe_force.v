// ============================================================================
// vmd_pipe_force.v : force components and the negated j force
// ============================================================================

// magnitude = floor(|s| x d / 2^20) per axis and the sign of the force on i,
// four cycles after the inputs, with every saturated bit set for a scalar
// whose limit acted. j_force is the force on j in two's complement, six cycles
// after the inputs.
module vmd_pipe_force (
    clk,
    scalar,
    scalar_ones,
    scalar_saturated,
    distance,
    sign,
    magnitude,
    saturated,
    negative,
    j_force
);

  `include "vmd_defs.vh"

  input wire clk;
  // Only the sign of scalar is used, and the checker reads the rest
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SCALAR_W-1:0] scalar;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SCALAR_W-2:0] scalar_ones;
  input wire scalar_saturated;
  input wire [3*DIST_LIMIT_LOG2-1:0] distance;
  input wire [2:0] sign;
  output wire [3*(FORCE_W-1)-1:0] magnitude;
  output wire [2:0] saturated;
  output wire [2:0] negative;
  output wire [3*FORCE_W-1:0] j_force;

  localparam D_W = DIST_LIMIT_LOG2;
  localparam M_W = FORCE_W - 1;
  localparam S = 32;
  localparam HI_W = FORCE_W - S;

  // |s| is taken as (s xor sign) + sign, and the + sign becomes one distance
  // added into the low column, so no stage negates the scalar.
  wire scalar_neg = scalar[SCALAR_W-1];

  // Saturation of the scalar, beside the products
  reg  sat_a_reg;
  reg  sat_b_reg;
  reg  sat_c_reg;
  reg  sat_reg;
  always @(posedge clk) begin
    sat_a_reg <= scalar_saturated;
    sat_b_reg <= sat_a_reg;
    sat_c_reg <= sat_b_reg;
    sat_reg   <= sat_c_reg;
  end

  assign saturated = {3{sat_reg}};

  genvar a;
  generate
    for (a = 0; a < 3; a = a + 1) begin : g_axis
      wire [D_W-1:0] d = distance[a*D_W+:D_W];

      // Partial products
      reg  [   31:0] m00_reg;
      reg  [   27:0] m01_reg;
      reg  [   31:0] m10_reg;
      reg  [   27:0] m11_reg;
      reg  [   22:0] m20_reg;
      reg  [   18:0] m21_reg;
      reg  [D_W-1:0] corr_reg;
      reg            neg_a_reg;
      always @(posedge clk) begin
        m00_reg   <= scalar_ones[15:0] * d[15:0];
        m01_reg   <= scalar_ones[15:0] * d[27:16];
        m10_reg   <= scalar_ones[31:16] * d[15:0];
        m11_reg   <= scalar_ones[31:16] * d[27:16];
        m20_reg   <= scalar_ones[38:32] * d[15:0];
        m21_reg   <= scalar_ones[38:32] * d[27:16];
        corr_reg  <= scalar_neg ? d : {D_W{1'b0}};
        neg_a_reg <= scalar_neg ^ sign[a];
      end

      // Columns of weight 0, 16, 32 and 48. Bits below 2^20 of the product
      // leave only their carries.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [32:0] col0_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [32:0] col16_reg;
      reg [28:0] col32_reg;
      reg [18:0] col48_reg;
      reg        neg_b_reg;
      always @(posedge clk) begin
        col0_reg  <= {1'b0, m00_reg} + {5'd0, corr_reg};
        col16_reg <= {5'd0, m01_reg} + {1'b0, m10_reg};
        col32_reg <= {1'b0, m11_reg} + {6'd0, m20_reg};
        col48_reg <= m21_reg;
        neg_b_reg <= neg_a_reg;
      end

      // Bits 31:16 of the product, and the upper part with the column 0 carry
      wire [16:0] low_sum = {1'b0, col0_reg[31:16]} + {1'b0, col16_reg[15:0]};
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [16:0] low_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [34:0] upper_reg;
      reg  [16:0] col16_top_reg;
      reg         neg_c_reg;
      always @(posedge clk) begin
        low_reg       <= low_sum;
        upper_reg     <= {6'd0, col32_reg} + {col48_reg, 16'd0} + {34'd0, col0_reg[32]};
        col16_top_reg <= col16_reg[32:16];
        neg_c_reg     <= neg_b_reg;
      end

      // Bits 66:32, the top three chosen by the carry of the word below. The
      // product is below 2^39 x 2^28, so bit 67 and up are always zero.
      wire [S:0] word_sum = {1'b0, upper_reg[31:0]} + {16'd0, col16_top_reg} +
          {{S{1'b0}}, low_reg[16]};
      wire [2:0] top_carry0 = upper_reg[34:32];
      wire [2:0] top_carry1 = upper_reg[34:32] + 3'd1;
      wire [2:0] top = word_sum[S] ? top_carry1 : top_carry0;
      reg [M_W-1:0] mag_reg;
      reg neg_reg;
      always @(posedge clk) begin
        mag_reg <= {top, word_sum[S-1:0], low_reg[15:4]};
        neg_reg <= neg_c_reg;
      end

      assign magnitude[a*M_W+:M_W] = mag_reg;
      assign negative[a]           = neg_reg;

      // Force on j is -F, so the magnitude is negated when the force on i is
      // positive.
      wire [   S:0] j_low_sum = {1'b0, neg_reg ? mag_reg[S-1:0] : ~mag_reg[S-1:0]} +
          {{S{1'b0}}, !neg_reg};
      wire [HI_W-1:0] j_high_op = neg_reg ? {1'b0, mag_reg[M_W-1:S]} : ~{1'b0, mag_reg[M_W-1:S]};
      reg [S-1:0] j_low_reg;
      reg j_carry_reg;
      reg [HI_W-1:0] j_high_op_reg;
      always @(posedge clk) begin
        j_low_reg     <= j_low_sum[S-1:0];
        j_carry_reg   <= j_low_sum[S];
        j_high_op_reg <= j_high_op;
      end

      reg [FORCE_W-1:0] j_force_reg;
      always @(posedge clk) begin
        j_force_reg <= {j_high_op_reg + {{(HI_W - 1) {1'b0}}, j_carry_reg}, j_low_reg};
      end

      assign j_force[a*FORCE_W+:FORCE_W] = j_force_reg;
    end
  endgenerate

endmodule
