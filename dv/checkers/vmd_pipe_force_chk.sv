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

  // Expected outputs as a ring of FORCE_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now.
  logic [3*M_W+5:0] expect_ring[FORCE_LAT];
  logic             known_ring [FORCE_LAT];
  int               slot;
  always @(posedge clk) begin
    expect_ring[slot] <= {mag_model, sat_model, neg_model};
    // The inverted scalar disagrees with the scalar only before the first
    // clock of a random start. The lane sum checker asserts it otherwise.
    known_ring[slot] <= !$isunknown(
        {scalar, scalar_ones, scalar_saturated, distance, sign}
    ) && scalar_ones == (scalar[SCALAR_W-2:0] ^ {(SCALAR_W - 1) {scalar[SCALAR_W-1]}});
    slot <= slot == FORCE_LAT - 1 ? 0 : slot + 1;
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

  // Forces on j and whether their inputs were known, as a ring of the
  // cycles from the magnitudes to the output
  localparam int J_DELAY = JOUT_LAT - FORCE_LAT;

  logic [3*FORCE_W-1:0] j_ring      [J_DELAY];
  logic                 j_known_ring[J_DELAY];
  int                   j_slot;
  always @(posedge clk) begin
    j_ring[j_slot]       <= j_model;
    j_known_ring[j_slot] <= !$isunknown({magnitude, negative});
    j_slot               <= j_slot == J_DELAY - 1 ? 0 : j_slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < JOUT_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic force_due;
  logic force_match;
  logic j_due;
  logic j_match;
  assign force_due   = age >= FORCE_LAT && known_ring[slot] === 1'b1;
  assign force_match = {magnitude, saturated, negative} == expect_ring[slot];
  assign j_due       = age >= JOUT_LAT && j_known_ring[j_slot];
  assign j_match     = j_force == j_ring[j_slot];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_force :
  assert property (force_due |-> force_match);
  a_j_force :
  assert property (j_due |-> j_match);

endmodule
