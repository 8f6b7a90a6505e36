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

  logic [HORNER_W-1:0] expect_q[STEP_LAT];
  logic                known_q [STEP_LAT];
  always @(posedge clk) begin
    expect_q[0] <= step(h_in, coef, frac);
    known_q[0]  <= !$isunknown({h_in, coef, frac});
    for (int k = 1; k < STEP_LAT; k++) begin
      expect_q[k] <= expect_q[k-1];
      known_q[k]  <= known_q[k-1];
    end
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < STEP_LAT) age <= age + 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_step :
  assert property (age >= STEP_LAT && known_q[STEP_LAT-1] === 1'b1 |-> h_out == expect_q[STEP_LAT-1]);
  a_bundle :
  assert property (age >= STEP_LAT && !$isunknown(
      $past(bundle_in, STEP_LAT)
  ) |-> bundle_out == $past(
      bundle_in, STEP_LAT
  ));

endmodule
