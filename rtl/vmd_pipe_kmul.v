// ============================================================================
// vmd_pipe_kmul.v : cubic result times lane coefficient, shifted
// ============================================================================

// product = (value x coef) >> shift for signed 32-bit operands, limited to
// the signed OUT_W-bit range, and saturated marks a product that the limit
// changed. Both appear four cycles after the inputs.
module vmd_pipe_kmul (
    clk,
    value,
    coef,
    shift,
    product,
    saturated
);

  parameter OUT_W = 64;

  `include "vmd_defs.vh"

  input wire clk;
  input wire [HORNER_W-1:0] value;
  input wire [COEF_K_W-1:0] coef;
  input wire [SHIFT_W-1:0] shift;
  output wire [OUT_W-1:0] product;
  output wire saturated;

  localparam W = HORNER_W;
  localparam H = W / 2;
  localparam P_W = 2 * W;

  // ==========================================================================
  // Partial products
  // ==========================================================================
  // The unsigned product is corrected by 2^32 times (a31 b + b31 a), the
  // difference between the signed and the unsigned readings of the operands.
  // Both terms are subtracted in the next stage, so that no add follows the
  // operand fan-out here.
  reg [W-1:0] pp_hh_reg;
  reg [W-1:0] pp_hl_reg;
  reg [W-1:0] pp_lh_reg;
  reg [W-1:0] pp_ll_reg;
  reg [W-1:0] corr_value_reg;
  reg [W-1:0] corr_coef_reg;
  reg [SHIFT_W-1:0] shift_a_reg;
  always @(posedge clk) begin
    pp_hh_reg      <= value[W-1:H] * coef[W-1:H];
    pp_hl_reg      <= value[W-1:H] * coef[H-1:0];
    pp_lh_reg      <= value[H-1:0] * coef[W-1:H];
    pp_ll_reg      <= value[H-1:0] * coef[H-1:0];
    corr_value_reg <= value[W-1] ? coef : {W{1'b0}};
    corr_coef_reg  <= coef[W-1] ? value : {W{1'b0}};
    shift_a_reg    <= shift;
  end

  // Middle column and corrected upper word
  reg [        W:0] mid_reg;
  reg [      W-1:0] upper_reg;
  reg [      W-1:0] low_reg;
  reg [SHIFT_W-1:0] shift_b_reg;
  always @(posedge clk) begin
    mid_reg     <= {1'b0, pp_hl_reg} + {1'b0, pp_lh_reg};
    upper_reg   <= pp_hh_reg - corr_value_reg - corr_coef_reg;
    low_reg     <= pp_ll_reg;
    shift_b_reg <= shift_a_reg;
  end

  // Lower word, and the upper word for both carries out of it
  wire [        W:0] lower_sum = {1'b0, low_reg} + {1'b0, mid_reg[H-1:0], {H{1'b0}}};
  wire [      W-1:0] upper_mid = {{(H - 1) {1'b0}}, mid_reg[W:H]};
  wire [      W-1:0] upper_carry0 = upper_reg + upper_mid;
  wire [      W-1:0] upper_carry1 = upper_reg + upper_mid + 1'b1;
  reg  [    P_W-1:0] full_reg;
  reg  [SHIFT_W-1:0] shift_c_reg;
  always @(posedge clk) begin
    full_reg    <= {lower_sum[W] ? upper_carry1 : upper_carry0, lower_sum[W-1:0]};
    shift_c_reg <= shift_b_reg;
  end

  // ==========================================================================
  // Shift and limit
  // ==========================================================================
  wire signed [  P_W-1:0] shifted = $signed(full_reg) >>> shift_c_reg;
  wire        [OUT_W-1:0] limited;
  wire                    out_of_range;

  generate
    if (OUT_W < P_W) begin : g_limit
      wire in_range = (&shifted[P_W-1:OUT_W-1]) || !(|shifted[P_W-1:OUT_W-1]);
      assign limited = in_range ? shifted[OUT_W-1:0] :
          {shifted[P_W-1], {(OUT_W - 1) {!shifted[P_W-1]}}};
      assign out_of_range = !in_range;
    end else begin : g_full
      assign limited      = shifted;
      assign out_of_range = 1'b0;
    end
  endgenerate

  reg [OUT_W-1:0] product_reg;
  reg             saturated_reg;
  always @(posedge clk) begin
    product_reg   <= limited;
    saturated_reg <= out_of_range;
  end

  assign product   = product_reg;
  assign saturated = saturated_reg;

endmodule
