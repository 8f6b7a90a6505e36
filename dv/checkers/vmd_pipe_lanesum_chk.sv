// ============================================================================
// vmd_pipe_lanesum_chk.sv : lane sums against their one-line forms
// ============================================================================

module vmd_pipe_lanesum_chk (
    clk,
    rst_n,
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

  localparam int SCALAR_LAT = 3;
  localparam int ENERGY_LAT = 4;

  input logic clk;
  input logic rst_n;
  input logic [3*SCALAR_W-1:0] lane_force;
  input logic [2:0] lane_saturated;
  input logic [3*ENERGY_W-1:0] lane_energy;
  input logic [SCALAR_W-1:0] scalar;
  input logic [SCALAR_W-2:0] scalar_ones;
  input logic scalar_saturated;
  input logic [ENERGY_W-1:0] energy;
  input logic [ENERGY_W/2-1:0] lj_energy_low;
  input logic [ENERGY_W/2-1:0] lj_energy_high;
  input logic [ENERGY_W/2-1:0] coulomb_energy_low;
  input logic [ENERGY_W/2-1:0] coulomb_energy_high;

  // Sums in 72 bits, then limited
  function automatic logic [71:0] wide(input logic [ENERGY_W-1:0] value, input int bits);
    logic [71:0] result;
    result = 72'(value[ENERGY_W-1:0]);
    for (int k = bits; k < 72; k++) result[k] = value[bits-1];
    return result;
  endfunction

  function automatic logic [71:0] limit(input logic [71:0] value, input int bits);
    logic [71:0] high;
    logic [71:0] low;
    high = (72'd1 << (bits - 1)) - 72'd1;
    low  = -(72'd1 << (bits - 1));
    if ($signed(value) > $signed(high)) return high;
    if ($signed(value) < $signed(low)) return low;
    return value;
  endfunction

  logic [71:0] force_sum;
  logic [71:0] energy_sum;
  logic [71:0] force_limited;
  logic [71:0] energy_limited;
  assign force_limited  = limit(force_sum, SCALAR_W);
  assign energy_limited = limit(energy_sum, ENERGY_W);
  always_comb begin
    force_sum  = '0;
    energy_sum = '0;
    for (int lane = 0; lane < 3; lane++) begin
      force_sum  = force_sum + wide(64'(lane_force[lane*SCALAR_W+:SCALAR_W]), SCALAR_W);
      energy_sum = energy_sum + wide(lane_energy[lane*ENERGY_W+:ENERGY_W], ENERGY_W);
    end
  end

  // Group sum terms: dispersion plus repulsion modulo 2^64, and the
  // electrostatic lane, low halves after one cycle and high halves after two
  logic [ENERGY_W-1:0] lj_sum;
  logic [ENERGY_W-1:0] lj_q         [2];
  logic [ENERGY_W-1:0] coulomb_q    [2];
  logic                group_known_q[2];
  assign lj_sum = lane_energy[0+:ENERGY_W] + lane_energy[ENERGY_W+:ENERGY_W];

  // Expected sums as rings of SCALAR_LAT and ENERGY_LAT entries, one written
  // a cycle. The entry at a ring's write slot is the one due now.
  logic [SCALAR_W-1:0] scalar_ring      [SCALAR_LAT];
  logic                scalar_sat_ring  [SCALAR_LAT];
  logic                force_known_ring [SCALAR_LAT];
  logic [ENERGY_W-1:0] energy_ring      [ENERGY_LAT];
  logic                energy_known_ring[ENERGY_LAT];
  int                  scalar_slot;
  int                  energy_slot;
  always @(posedge clk) begin
    scalar_ring[scalar_slot]       <= force_limited[SCALAR_W-1:0];
    scalar_sat_ring[scalar_slot]   <= (|lane_saturated) || force_limited != force_sum;
    force_known_ring[scalar_slot]  <= !$isunknown({lane_force, lane_saturated});
    energy_ring[energy_slot]       <= energy_limited[ENERGY_W-1:0];
    energy_known_ring[energy_slot] <= !$isunknown(lane_energy);
    lj_q[0]                        <= lj_sum;
    lj_q[1]                        <= lj_q[0];
    coulomb_q[0]                   <= lane_energy[2*ENERGY_W+:ENERGY_W];
    coulomb_q[1]                   <= coulomb_q[0];
    group_known_q[0]               <= !$isunknown(lane_energy);
    group_known_q[1]               <= group_known_q[0];
    scalar_slot                    <= scalar_slot == SCALAR_LAT - 1 ? 0 : scalar_slot + 1;
    energy_slot                    <= energy_slot == ENERGY_LAT - 1 ? 0 : energy_slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < ENERGY_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic scalar_due;
  logic energy_due;
  logic low_due;
  logic high_due;
  logic scalar_match;
  logic scalar_sat_match;
  logic ones_match;
  logic energy_match;
  logic lj_low_match;
  logic lj_high_match;
  logic coulomb_low_match;
  logic coulomb_high_match;
  logic sum_limited;
  assign scalar_due = age >= SCALAR_LAT && force_known_ring[scalar_slot] === 1'b1;
  assign energy_due = age >= ENERGY_LAT && energy_known_ring[energy_slot] === 1'b1;
  assign low_due = age >= 1 && group_known_q[0] === 1'b1;
  assign high_due = age >= 2 && group_known_q[1] === 1'b1;
  assign scalar_match = scalar == scalar_ring[scalar_slot];
  assign scalar_sat_match = scalar_saturated == scalar_sat_ring[scalar_slot];
  assign ones_match = scalar_ones == (scalar[SCALAR_W-2:0] ^ {(SCALAR_W - 1) {scalar[SCALAR_W-1]}});
  assign energy_match = energy == energy_ring[energy_slot];
  assign lj_low_match = lj_energy_low == lj_q[0][ENERGY_W/2-1:0];
  assign lj_high_match = lj_energy_high == lj_q[1][ENERGY_W-1:ENERGY_W/2];
  assign coulomb_low_match = coulomb_energy_low == coulomb_q[0][ENERGY_W/2-1:0];
  assign coulomb_high_match = coulomb_energy_high == coulomb_q[1][ENERGY_W-1:ENERGY_W/2];
  assign sum_limited = force_limited != force_sum;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_scalar :
  assert property (scalar_due |-> scalar_match);
  a_scalar_saturated :
  assert property (scalar_due |-> scalar_sat_match);
  a_scalar_ones :
  assert property (scalar_due |-> ones_match);
  a_energy :
  assert property (energy_due |-> energy_match);

  a_lj_low :
  assert property (low_due |-> lj_low_match);
  a_lj_high :
  assert property (high_due |-> lj_high_match);
  a_coulomb_low :
  assert property (low_due |-> coulomb_low_match);
  a_coulomb_high :
  assert property (high_due |-> coulomb_high_match);

  // Coverage
  c_lane_limit_only :
  cover property (|lane_saturated && !sum_limited);
  c_sum_limit_only :
  cover property (!(|lane_saturated) && sum_limited);

endmodule
