// ============================================================================
// vmd_kernel_lane_step_chk.sv : Horner step against its one-line form
// ============================================================================

module vmd_kernel_lane_step_chk #(
    parameter BUNDLE_W = 6
) (
    clk,
    rst_n,
    h_in,
    coef,
    frac,
    bundle_in,
    h_out,
    bundle_out
);

  `include "vmd_defs.vh"

  localparam int STEP_LAT = 3;

  input logic clk;
  input logic rst_n;
  input logic [HORNER_W-1:0] h_in;
  input logic [COEF_W-1:0] coef;
  input logic [HORNER_T_W-1:0] frac;
  input logic [BUNDLE_W-1:0] bundle_in;
  input logic [HORNER_W-1:0] h_out;
  input logic [BUNDLE_W-1:0] bundle_out;

  function automatic logic [HORNER_W-1:0] step(
      input logic [HORNER_W-1:0] h, input logic [COEF_W-1:0] c, input logic [HORNER_T_W-1:0] t);
    longint product;
    longint sum;
    product = longint'($signed(h)) * longint'({1'b0, t});
    sum = longint'($signed(c)) + (product >>> HORNER_T_W);
    return sum[HORNER_W-1:0];
  endfunction

  // Expected results as a ring of STEP_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now.
  logic [HORNER_W-1:0] expect_ring[STEP_LAT];
  logic                known_ring [STEP_LAT];
  logic [BUNDLE_W-1:0] bundle_ring[STEP_LAT];
  int                  slot;
  always @(posedge clk) begin
    expect_ring[slot] <= step(h_in, coef, frac);
    known_ring[slot] <= !$isunknown({h_in, coef, frac});
    bundle_ring[slot] <= bundle_in;
    slot <= slot == STEP_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < STEP_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic step_due;
  logic step_match;
  logic bundle_due;
  logic bundle_match;
  assign step_due     = age >= STEP_LAT && known_ring[slot] === 1'b1;
  assign step_match   = h_out == expect_ring[slot];
  assign bundle_due   = age >= STEP_LAT && !$isunknown(bundle_ring[slot]);
  assign bundle_match = bundle_out == bundle_ring[slot];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_step :
  assert property (step_due |-> step_match);
  a_bundle :
  assert property (bundle_due |-> bundle_match);

endmodule
