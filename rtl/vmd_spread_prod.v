// ============================================================================
// vmd_spread_prod.v : outer product of one grid plane
// ============================================================================

module vmd_spread_prod (
    clk,
    advance,
    in_magnitude,
    in_negative,
    in_weight_x,
    in_weights_y,
    in_remainder_two_y,
    in_weights_z,
    in_remainder_two_z,
    out_values
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire advance;

  // Plane operands, taken with the beat
  input wire [CHARGE_W-1:0] in_magnitude;
  input wire in_negative;
  input wire [SPREAD_WEIGHT_W-1:0] in_weight_x;

  // Explicit y weights W(3), middle, W(0), read with the plane value one
  // advancing cycle later
  input wire [(SPREAD_ORDER-1)*SPREAD_WEIGHT_W-1:0] in_weights_y;
  input wire in_remainder_two_y;

  // Explicit z weights, read with the rows four advancing cycles later
  input wire [(SPREAD_ORDER-1)*SPREAD_WEIGHT_W-1:0] in_weights_z;
  input wire in_remainder_two_z;

  output wire [SPREAD_VALS*SPREAD_VAL_W-1:0] out_values;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  // Every magnitude is at most 32,768 x 43,691, below 2^31.
  localparam W_W = SPREAD_WEIGHT_W;
  localparam V_W = SPREAD_VAL_W;
  localparam MAG_W = V_W - 1;
  localparam HALF_W = W_W;
  localparam PART_W = 2 * HALF_W;
  localparam HIGH_W = MAG_W;
  localparam ORDER = SPREAD_ORDER;
  localparam EXPLICIT = ORDER - 1;

  // ==========================================================================
  // Plane value
  // ==========================================================================
  reg [MAG_W-1:0] plane_a_reg;
  reg negative_a_reg;

  always @(posedge clk) begin
    if (advance) begin
      plane_a_reg    <= in_magnitude * in_weight_x;
      negative_a_reg <= in_negative;
    end
  end

  // ==========================================================================
  // Products along y
  // ==========================================================================
  wire [EXPLICIT*MAG_W-1:0] row_explicit;

  reg [MAG_W-1:0] plane_b_reg;
  reg [MAG_W-1:0] plane_c_reg;
  reg two_y_b_reg;
  reg two_y_c_reg;
  reg negative_b_reg;
  reg negative_c_reg;

  genvar b;
  genvar e;
  generate
    for (e = 0; e < EXPLICIT; e = e + 1) begin : g_row
      wire [W_W-1:0] weight = in_weights_y[e*W_W+:W_W];

      reg [HIGH_W-1:0] high_reg;
      // Low bits dropped by the floor
      /* verilator lint_off UNUSEDSIGNAL */
      reg [PART_W-1:0] low_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [MAG_W-1:0] value_reg;

      always @(posedge clk) begin
        if (advance) begin
          high_reg  <= plane_a_reg[MAG_W-1:HALF_W] * weight;
          low_reg   <= plane_a_reg[HALF_W-1:0] * weight;
          value_reg <= high_reg + {{(MAG_W - HALF_W) {1'b0}}, low_reg[PART_W-1:HALF_W]};
        end
      end

      assign row_explicit[e*MAG_W+:MAG_W] = value_reg;
    end
  endgenerate

  // Operands of the remainder
  always @(posedge clk) begin
    if (advance) begin
      plane_b_reg    <= plane_a_reg;
      plane_c_reg    <= plane_b_reg;
      two_y_b_reg    <= in_remainder_two_y;
      two_y_c_reg    <= two_y_b_reg;
      negative_b_reg <= negative_a_reg;
      negative_c_reg <= negative_b_reg;
    end
  end

  // ==========================================================================
  // Remainder along y
  // ==========================================================================
  wire [MAG_W-1:0] row_remainder;

  vmd_spread_remainder #(
      .WIDTH(MAG_W)
  ) u_row_remainder (
      .whole (plane_c_reg),
      .part_0(row_explicit[0+:MAG_W]),
      .part_1(row_explicit[MAG_W+:MAG_W]),
      .part_2(row_explicit[2*MAG_W+:MAG_W]),
      .negate(1'b0),
      .value (row_remainder)
  );

  // Rows in beat order
  reg [ORDER*MAG_W-1:0] rows_reg;
  reg negative_d_reg;

  always @(posedge clk) begin
    if (advance) begin
      rows_reg <= {
        row_explicit[2*MAG_W+:MAG_W],
        two_y_c_reg ? row_remainder : row_explicit[MAG_W+:MAG_W],
        two_y_c_reg ? row_explicit[MAG_W+:MAG_W] : row_remainder,
        row_explicit[0+:MAG_W]
      };
      negative_d_reg <= negative_c_reg;
    end
  end

  // ==========================================================================
  // Products along z
  // ==========================================================================
  wire [ORDER*EXPLICIT*MAG_W-1:0] point_explicit;

  reg [ORDER*MAG_W-1:0] rows_e_reg;
  reg [ORDER*MAG_W-1:0] rows_f_reg;
  reg two_z_e_reg;
  reg two_z_f_reg;
  reg negative_e_reg;
  reg negative_f_reg;

  generate
    for (b = 0; b < ORDER; b = b + 1) begin : g_column
      wire [MAG_W-1:0] row = rows_reg[b*MAG_W+:MAG_W];

      for (e = 0; e < EXPLICIT; e = e + 1) begin : g_point
        wire [W_W-1:0] weight = in_weights_z[e*W_W+:W_W];

        reg [HIGH_W-1:0] high_reg;
        /* verilator lint_off UNUSEDSIGNAL */
        reg [PART_W-1:0] low_reg;
        /* verilator lint_on UNUSEDSIGNAL */
        reg [MAG_W-1:0] value_reg;

        always @(posedge clk) begin
          if (advance) begin
            high_reg  <= row[MAG_W-1:HALF_W] * weight;
            low_reg   <= row[HALF_W-1:0] * weight;
            value_reg <= high_reg + {{(MAG_W - HALF_W) {1'b0}}, low_reg[PART_W-1:HALF_W]};
          end
        end

        assign point_explicit[(b*EXPLICIT+e)*MAG_W+:MAG_W] = value_reg;
      end
    end
  endgenerate

  // Rows and flags to the last stage
  always @(posedge clk) begin
    if (advance) begin
      rows_e_reg     <= rows_reg;
      rows_f_reg     <= rows_e_reg;
      two_z_e_reg    <= in_remainder_two_z;
      two_z_f_reg    <= two_z_e_reg;
      negative_e_reg <= negative_d_reg;
      negative_f_reg <= negative_e_reg;
    end
  end

  // ==========================================================================
  // Remainder along z and sign
  // ==========================================================================
  // Both signs of every value are formed before the choice, so the sign flag,
  // which every bit of the beat reads, only selects and stays off the carry
  // chains.
  reg [ORDER*ORDER*V_W-1:0] values_reg;

  generate
    for (b = 0; b < ORDER; b = b + 1) begin : g_value
      wire [EXPLICIT*V_W-1:0] positive_explicit;
      wire [EXPLICIT*V_W-1:0] negative_explicit;
      wire [V_W-1:0] whole = {1'b0, rows_f_reg[b*MAG_W+:MAG_W]};
      wire [V_W-1:0] positive_remainder;
      wire [V_W-1:0] negative_remainder;

      // Explicit values
      for (e = 0; e < EXPLICIT; e = e + 1) begin : g_sign
        wire [V_W-1:0] magnitude = {1'b0, point_explicit[(b*EXPLICIT+e)*MAG_W+:MAG_W]};
        assign positive_explicit[e*V_W+:V_W] = magnitude;
        assign negative_explicit[e*V_W+:V_W] = -magnitude;
      end

      // Remainder of each sign
      vmd_spread_remainder #(
          .WIDTH(V_W)
      ) u_positive_remainder (
          .whole (whole),
          .part_0(positive_explicit[0+:V_W]),
          .part_1(positive_explicit[V_W+:V_W]),
          .part_2(positive_explicit[2*V_W+:V_W]),
          .negate(1'b0),
          .value (positive_remainder)
      );

      vmd_spread_remainder #(
          .WIDTH(V_W)
      ) u_negative_remainder (
          .whole (whole),
          .part_0(positive_explicit[0+:V_W]),
          .part_1(positive_explicit[V_W+:V_W]),
          .part_2(positive_explicit[2*V_W+:V_W]),
          .negate(1'b1),
          .value (negative_remainder)
      );

      wire [EXPLICIT*V_W-1:0] signed_explicit = negative_f_reg ? negative_explicit : positive_explicit;
      wire [V_W-1:0] signed_remainder = negative_f_reg ? negative_remainder : positive_remainder;

      // Values in beat order
      always @(posedge clk) begin
        if (advance) begin
          values_reg[b*ORDER*V_W+:ORDER*V_W] <= {
            signed_explicit[2*V_W+:V_W],
            two_z_f_reg ? signed_remainder : signed_explicit[V_W+:V_W],
            two_z_f_reg ? signed_explicit[V_W+:V_W] : signed_remainder,
            signed_explicit[0+:V_W]
          };
        end
      end
    end
  endgenerate

  assign out_values = values_reg;

endmodule
