// ============================================================================
// vmd_kernel_lane_step.v : one Horner step over three stages
// ============================================================================

// h_out = wrap_32(coef + floor(h_in x frac / 2^16)), three cycles after the
// inputs. Bundle is a pass-through for fields that later steps need.
module vmd_kernel_lane_step (
    clk,
    h_in,
    coef,
    frac,
    bundle_in,
    h_out,
    bundle_out
);

  parameter BUNDLE_W = 6;

  `include "vmd_defs.vh"

  input wire clk;
  input wire [HORNER_W-1:0] h_in;
  input wire [COEF_W-1:0] coef;
  input wire [HORNER_T_W-1:0] frac;
  input wire [BUNDLE_W-1:0] bundle_in;
  output wire [HORNER_W-1:0] h_out;
  output wire [BUNDLE_W-1:0] bundle_out;

  localparam HALF_W = HORNER_W / 2;

  // Partial products of the unsigned halves. A negative h_in adds
  // -frac x 2^32 to the product, which after the shift is -frac x 2^16 and is
  // folded into the addend.
  wire [HORNER_W-1:0] coef_wide = {{(HORNER_W - COEF_W) {coef[COEF_W-1]}}, coef};
  wire [    HALF_W-1:0] addend_upper = coef_wide[HORNER_W-1:HALF_W] -
      (h_in[HORNER_W-1] ? frac : {HALF_W{1'b0}});

  reg [HORNER_W-1:0] prod_high_reg;
  // Only the upper half of the low product survives the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg [HORNER_W-1:0] prod_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [HORNER_W-1:0] addend_reg;
  reg [BUNDLE_W-1:0] bundle_a_reg;
  always @(posedge clk) begin
    prod_high_reg <= h_in[HORNER_W-1:HALF_W] * frac;
    prod_low_reg  <= h_in[HALF_W-1:0] * frac;
    addend_reg    <= {addend_upper, coef_wide[HALF_W-1:0]};
    bundle_a_reg  <= bundle_in;
  end

  // Lower half of the three-term sum with its carry of up to 2, and the
  // upper half without that carry
  wire [HALF_W+1:0] lower_sum = {2'b00, prod_high_reg[HALF_W-1:0]} +
      {2'b00, prod_low_reg[HORNER_W-1:HALF_W]} + {2'b00, addend_reg[HALF_W-1:0]};
  reg [HALF_W-1:0] lower_reg;
  reg [1:0] lower_carry_reg;
  reg [HALF_W-1:0] upper_reg;
  reg [BUNDLE_W-1:0] bundle_b_reg;
  always @(posedge clk) begin
    lower_reg       <= lower_sum[HALF_W-1:0];
    lower_carry_reg <= lower_sum[HALF_W+1:HALF_W];
    upper_reg       <= prod_high_reg[HORNER_W-1:HALF_W] + addend_reg[HORNER_W-1:HALF_W];
    bundle_b_reg    <= bundle_a_reg;
  end

  // Upper half with the carry
  reg [HORNER_W-1:0] h_reg;
  reg [BUNDLE_W-1:0] bundle_c_reg;
  always @(posedge clk) begin
    h_reg        <= {upper_reg + {{(HALF_W - 2) {1'b0}}, lower_carry_reg}, lower_reg};
    bundle_c_reg <= bundle_b_reg;
  end

  assign h_out      = h_reg;
  assign bundle_out = bundle_c_reg;

endmodule
