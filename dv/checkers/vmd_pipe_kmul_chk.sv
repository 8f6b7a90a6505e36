// ============================================================================
// vmd_pipe_kmul_chk.sv : lane product against its one-line form
// ============================================================================

module vmd_pipe_kmul_chk #(
    parameter OUT_W = 64
) (
    clk,
    rst_n,
    value,
    coef,
    shift,
    product,
    saturated
);

  `include "vmd_defs.vh"

  localparam int KMUL_LAT = 4;

  input logic clk;
  input logic rst_n;
  input logic [HORNER_W-1:0] value;
  input logic [COEF_K_W-1:0] coef;
  input logic [SHIFT_W-1:0] shift;
  input logic [OUT_W-1:0] product;
  input logic saturated;

  // Product and limit flag
  function automatic logic [OUT_W:0] model(
      input logic [HORNER_W-1:0] h, input logic [COEF_K_W-1:0] k, input logic [SHIFT_W-1:0] e);
    longint full;
    longint low;
    longint high;
    full = (longint'($signed(h)) * longint'($signed(k))) >>> e;
    if (OUT_W >= 64) return {1'b0, full[OUT_W-1:0]};
    high = (longint'(1) <<< (OUT_W - 1)) - 1;
    low  = -(longint'(1) <<< (OUT_W - 1));
    if (full > high) return {1'b1, high[OUT_W-1:0]};
    if (full < low) return {1'b1, low[OUT_W-1:0]};
    return {1'b0, full[OUT_W-1:0]};
  endfunction

  logic [OUT_W:0] expect_q[KMUL_LAT];
  logic           known_q [KMUL_LAT];
  always @(posedge clk) begin
    expect_q[0] <= model(value, coef, shift);
    known_q[0]  <= !$isunknown({value, coef, shift});
    for (int k = 1; k < KMUL_LAT; k++) begin
      expect_q[k] <= expect_q[k-1];
      known_q[k]  <= known_q[k-1];
    end
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < KMUL_LAT) age <= age + 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_product :
  assert property (age >= KMUL_LAT && known_q[KMUL_LAT-1] === 1'b1 |->
                   {saturated, product} == expect_q[KMUL_LAT-1]);

  if (OUT_W < 64) begin : g_limit
    c_saturated :
    cover property (saturated);
  end

endmodule
