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

  // Expected products as a ring of KMUL_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now.
  logic [OUT_W:0] expect_ring[KMUL_LAT];
  logic           known_ring [KMUL_LAT];
  int             slot;
  always @(posedge clk) begin
    expect_ring[slot] <= model(value, coef, shift);
    known_ring[slot] <= !$isunknown({value, coef, shift});
    slot <= slot == KMUL_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < KMUL_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic product_due;
  logic product_match;
  assign product_due   = age >= KMUL_LAT && known_ring[slot] === 1'b1;
  assign product_match = {saturated, product} == expect_ring[slot];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_product :
  assert property (product_due |-> product_match);

  if (OUT_W < 64) begin : g_limit
    c_saturated :
    cover property (saturated);
  end

endmodule
