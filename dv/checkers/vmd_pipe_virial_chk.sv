// ============================================================================
// vmd_pipe_virial_chk.sv : virial products against their one-line forms
// ============================================================================

module vmd_pipe_virial_chk (
    clk,
    rst_n,
    distance,
    magnitude,
    sign,
    negative,
    value,
    value_neg
);

  `include "vmd_defs.vh"

  localparam int VIRIAL_LAT = 4;
  localparam int D_W = DIST_LIMIT_LOG2;
  localparam int M_W = FORCE_W - 1;
  localparam int V_W = ENERGY_W - 1;
  localparam int AXIS_A[VIRIAL_N] = '{0, 1, 2, 0, 0, 1};
  localparam int AXIS_B[VIRIAL_N] = '{0, 1, 2, 1, 2, 2};

  input logic clk;
  input logic rst_n;
  input logic [3*D_W-1:0] distance;
  input logic [3*M_W-1:0] magnitude;
  input logic [2:0] sign;
  input logic [2:0] negative;
  input logic [VIRIAL_N*V_W-1:0] value;
  input logic [VIRIAL_N-1:0] value_neg;

  logic [VIRIAL_N*V_W-1:0] value_model;
  logic [   VIRIAL_N-1:0] neg_model;
  always_comb begin
    for (int v = 0; v < VIRIAL_N; v++) begin
      logic [95:0] product;
      product = 96'(distance[AXIS_A[v]*D_W+:D_W]) * 96'(magnitude[AXIS_B[v]*M_W+:M_W]);
      product = product >> VIRIAL_SHIFT;
      if (product > (96'(1) << V_W) - 1) product = (96'(1) << V_W) - 1;
      value_model[v*V_W+:V_W] = product[V_W-1:0];
      neg_model[v] = sign[AXIS_A[v]] ^ negative[AXIS_B[v]];
    end
  end

  // Expected products as a ring of VIRIAL_LAT entries, one written a cycle.
  // The entry at the write slot is the one due now.
  logic [VIRIAL_N*V_W+VIRIAL_N-1:0] expect_ring[VIRIAL_LAT];
  logic                             known_ring [VIRIAL_LAT];
  int                               slot;
  always @(posedge clk) begin
    expect_ring[slot] <= {value_model, neg_model};
    known_ring[slot] <= !$isunknown({distance, magnitude, sign, negative});
    slot <= slot == VIRIAL_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < VIRIAL_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic virial_due;
  logic virial_match;
  assign virial_due   = age >= VIRIAL_LAT && known_ring[slot] === 1'b1;
  assign virial_match = {value, value_neg} == expect_ring[slot];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_virial :
  assert property (virial_due |-> virial_match);

endmodule
