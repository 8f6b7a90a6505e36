// ============================================================================
// vmd_pipe_force_chk.sv : force components against their one-line forms
// ============================================================================

module vmd_pipe_force_chk (
    clk,
    rst_n,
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

  localparam int FORCE_LAT = 4;
  localparam int JOUT_LAT = 6;
  localparam int D_W = DIST_LIMIT_LOG2;
  localparam int M_W = FORCE_W - 1;

  input logic clk;
  input logic rst_n;
  input logic [SCALAR_W-1:0] scalar;
  input logic [SCALAR_W-2:0] scalar_ones;
  input logic scalar_saturated;
  input logic [3*D_W-1:0] distance;
  input logic [2:0] sign;
  input logic [3*M_W-1:0] magnitude;
  input logic [2:0] saturated;
  input logic [2:0] negative;
  input logic [3*FORCE_W-1:0] j_force;

  // |s| x d in 96 bits, shifted. A limited scalar flags every axis.
  logic [SCALAR_W-1:0] scalar_mag;
  logic [   3*M_W-1:0] mag_model;
  logic [         2:0] sat_model;
  logic [         2:0] neg_model;
  assign scalar_mag = scalar[SCALAR_W-1] ? -scalar : scalar;
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      logic [95:0] product;
      product = 96'(scalar_mag) * 96'(distance[a*D_W+:D_W]);
      product = product >> FORCE_SHIFT;
      sat_model[a] = scalar_saturated;
      mag_model[a*M_W+:M_W] = product[M_W-1:0];
      neg_model[a] = scalar[SCALAR_W-1] ^ sign[a];
    end
  end

  logic [3*M_W+5:0] expect_q[FORCE_LAT];
  logic             known_q [FORCE_LAT];
  always @(posedge clk) begin
    expect_q[0] <= {mag_model, sat_model, neg_model};
    // The inverted scalar disagrees with the scalar only before the first
    // clock of a random start. The lane sum checker asserts it otherwise.
    known_q[0]  <= !$isunknown({scalar, scalar_ones, scalar_saturated, distance, sign}) &&
        scalar_ones == (scalar[SCALAR_W-2:0] ^ {(SCALAR_W - 1) {scalar[SCALAR_W-1]}});
    for (int k = 1; k < FORCE_LAT; k++) begin
      expect_q[k] <= expect_q[k-1];
      known_q[k]  <= known_q[k-1];
    end
  end

  // Force on j is -F, F = -magnitude when negative
  logic [3*FORCE_W-1:0] j_model;
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      logic [FORCE_W-1:0] mag;
      mag = {1'b0, magnitude[a*M_W+:M_W]};
      j_model[a*FORCE_W+:FORCE_W] = negative[a] ? mag : -mag;
    end
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < JOUT_LAT) age <= age + 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_force :
  assert property (age >= FORCE_LAT && known_q[FORCE_LAT-1] === 1'b1 |->
                   {magnitude, saturated, negative} == expect_q[FORCE_LAT-1]);
  a_j_force :
  assert property (age >= JOUT_LAT && !$isunknown(
      $past({magnitude, negative}, JOUT_LAT - FORCE_LAT)
  ) |-> j_force == $past(
      j_model, JOUT_LAT - FORCE_LAT
  ));

endmodule
