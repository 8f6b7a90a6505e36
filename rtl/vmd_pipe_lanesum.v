// ============================================================================
// vmd_pipe_lanesum.v : lane sums for force scalar and energy
// ============================================================================

// scalar = sat_40(sum of the three lane forces), three cycles after the
// inputs, and energy = sat_64(sum of the three lane energies), four cycles
// after them. The sums run in 32-bit slices, each one a cycle behind
// the slice below it. scalar_saturated comes with scalar and is set when a
// lane limit or the limit of the sum acted. scalar_ones holds the lower bits of
// scalar, inverted when scalar is negative. The group sums take the
// dispersion-plus-repulsion sum modulo 2^64 and the electrostatic lane energy
// as the slices hold them: the low halves one cycle after the inputs and the
// high halves two cycles after them.
module vmd_pipe_lanesum (
    clk,
    lane_force,
    lane_saturated,
    lane_energy,
    scalar,
    scalar_ones,
    scalar_saturated,
    energy,
    lj_energy_low,
    lj_energy_high,
    coulomb_energy_low,
    coulomb_energy_high
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire [3*SCALAR_W-1:0] lane_force;
  input wire [2:0] lane_saturated;
  input wire [3*ENERGY_W-1:0] lane_energy;
  output wire [SCALAR_W-1:0] scalar;
  output wire [SCALAR_W-2:0] scalar_ones;
  output wire scalar_saturated;
  output wire [ENERGY_W-1:0] energy;
  output wire [ENERGY_W/2-1:0] lj_energy_low;
  output wire [ENERGY_W/2-1:0] lj_energy_high;
  output wire [ENERGY_W/2-1:0] coulomb_energy_low;
  output wire [ENERGY_W/2-1:0] coulomb_energy_high;

  localparam S = 32;
  localparam SF_TOP_W = SCALAR_W - S;
  localparam SUM_TOP_W = SF_TOP_W + 3;

  // ==========================================================================
  // Force scalar
  // ==========================================================================
  wire [SCALAR_W-1:0] force0 = lane_force[0*SCALAR_W+:SCALAR_W];
  wire [SCALAR_W-1:0] force1 = lane_force[1*SCALAR_W+:SCALAR_W];
  wire [SCALAR_W-1:0] force2 = lane_force[2*SCALAR_W+:SCALAR_W];

  // Dispersion plus repulsion, low slice
  reg  [         S:0] force_a_low_reg;
  reg  [SF_TOP_W-1:0] force0_top_reg;
  reg  [SF_TOP_W-1:0] force1_top_reg;
  reg  [SCALAR_W-1:0] force2_a_reg;
  reg                 lane_sat_a_reg;
  always @(posedge clk) begin
    force_a_low_reg <= {1'b0, force0[S-1:0]} + {1'b0, force1[S-1:0]};
    force0_top_reg  <= force0[SCALAR_W-1:S];
    force1_top_reg  <= force1[SCALAR_W-1:S];
    force2_a_reg    <= force2;
    lane_sat_a_reg  <= |lane_saturated;
  end

  // Upper slice of the first sum, low slice of the second
  reg [SUM_TOP_W-1:0] force_a_top_reg;
  reg [          S:0] force_b_low_reg;
  reg [ SF_TOP_W-1:0] force2_top_reg;
  reg                 lane_sat_b_reg;
  always @(posedge clk) begin
    force_a_top_reg <= {{3{force0_top_reg[SF_TOP_W-1]}}, force0_top_reg} +
        {{3{force1_top_reg[SF_TOP_W-1]}}, force1_top_reg} +
        {{(SUM_TOP_W - 1) {1'b0}}, force_a_low_reg[S]};
    force_b_low_reg <= {1'b0, force_a_low_reg[S-1:0]} + {1'b0, force2_a_reg[S-1:0]};
    force2_top_reg <= force2_a_reg[SCALAR_W-1:S];
    lane_sat_b_reg <= lane_sat_a_reg;
  end

  // Upper slice of the second sum and the limit
  wire [SUM_TOP_W-1:0] force_b_top = force_a_top_reg +
      {{3{force2_top_reg[SF_TOP_W-1]}}, force2_top_reg} +
      {{(SUM_TOP_W - 1) {1'b0}}, force_b_low_reg[S]};
  wire force_in_range = (&force_b_top[SUM_TOP_W-1:SF_TOP_W-1]) ||
      !(|force_b_top[SUM_TOP_W-1:SF_TOP_W-1]);
  wire force_sign = force_b_top[SUM_TOP_W-1];
  wire [SCALAR_W-1:0] force_limited = force_in_range ?
      {force_b_top[SF_TOP_W-1:0], force_b_low_reg[S-1:0]} :
      {force_sign, {(SCALAR_W - 1) {!force_sign}}};

  // The one's complement of a negative scalar is also registered here, so the
  // force products do not wait for the sign to fan out.
  reg [SCALAR_W-1:0] scalar_reg;
  reg [SCALAR_W-2:0] scalar_ones_reg;
  reg scalar_sat_reg;
  always @(posedge clk) begin
    scalar_sat_reg  <= lane_sat_b_reg || !force_in_range;
    scalar_reg      <= force_limited;
    scalar_ones_reg <= force_limited[SCALAR_W-2:0] ^ {(SCALAR_W - 1) {force_sign}};
  end

  // ==========================================================================
  // Energy
  // ==========================================================================
  wire [ENERGY_W-1:0] energy0 = lane_energy[0*ENERGY_W+:ENERGY_W];
  wire [ENERGY_W-1:0] energy1 = lane_energy[1*ENERGY_W+:ENERGY_W];
  wire [ENERGY_W-1:0] energy2 = lane_energy[2*ENERGY_W+:ENERGY_W];

  reg  [         S:0] energy_a_low_reg;
  reg  [       S-1:0] energy0_high_reg;
  reg  [       S-1:0] energy1_high_reg;
  reg  [ENERGY_W-1:0] energy2_a_reg;
  always @(posedge clk) begin
    energy_a_low_reg <= {1'b0, energy0[S-1:0]} + {1'b0, energy1[S-1:0]};
    energy0_high_reg <= energy0[ENERGY_W-1:S];
    energy1_high_reg <= energy1[ENERGY_W-1:S];
    energy2_a_reg    <= energy2;
  end

  // The first sum needs 65 bits, so its upper slice keeps one more bit.
  reg [  S:0] energy_a_high_reg;
  reg [  S:0] energy_b_low_reg;
  reg [S-1:0] energy2_high_reg;
  always @(posedge clk) begin
    energy_a_high_reg <= {energy0_high_reg[S-1], energy0_high_reg} +
        {energy1_high_reg[S-1], energy1_high_reg} + {{S{1'b0}}, energy_a_low_reg[S]};
    energy_b_low_reg <= {1'b0, energy_a_low_reg[S-1:0]} + {1'b0, energy2_a_reg[S-1:0]};
    energy2_high_reg <= energy2_a_reg[ENERGY_W-1:S];
  end

  // Second sum, 66 bits: a 32-bit middle slice and a two-bit top chosen by
  // its carry
  wire [S:0] energy_b_mid = {1'b0, energy_a_high_reg[S-1:0]} + {1'b0, energy2_high_reg} +
      {{S{1'b0}}, energy_b_low_reg[S]};
  wire [1:0] energy_top_base = {2{energy_a_high_reg[S]}} + {2{energy2_high_reg[S-1]}};
  wire [1:0] energy_top_carry = energy_top_base + 2'd1;
  reg [S-1:0] energy_b_lower_reg;
  reg [S-1:0] energy_b_mid_reg;
  reg [1:0] energy_b_top_reg;
  always @(posedge clk) begin
    energy_b_lower_reg <= energy_b_low_reg[S-1:0];
    energy_b_mid_reg   <= energy_b_mid[S-1:0];
    energy_b_top_reg   <= energy_b_mid[S] ? energy_top_carry : energy_top_base;
  end

  // Limit to 64 bits
  wire energy_in_range = (energy_b_top_reg == {2{energy_b_mid_reg[S-1]}});
  reg [ENERGY_W-1:0] energy_reg;
  always @(posedge clk) begin
    if (energy_in_range) begin
      energy_reg <= {energy_b_mid_reg, energy_b_lower_reg};
    end else begin
      energy_reg <= {energy_b_top_reg[1], {(ENERGY_W - 1) {!energy_b_top_reg[1]}}};
    end
  end

  assign scalar              = scalar_reg;
  assign scalar_ones         = scalar_ones_reg;
  assign scalar_saturated    = scalar_sat_reg;
  assign energy              = energy_reg;

  // Group sum terms
  assign lj_energy_low       = energy_a_low_reg[S-1:0];
  assign lj_energy_high      = energy_a_high_reg[S-1:0];
  assign coulomb_energy_low  = energy2_a_reg[S-1:0];
  assign coulomb_energy_high = energy2_high_reg;

endmodule
