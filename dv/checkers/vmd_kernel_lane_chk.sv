// ============================================================================
// vmd_kernel_lane_chk.sv : lane results against a shadow table
// ============================================================================

module vmd_kernel_lane_chk #(
    parameter SEL_W = 1
) (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_sel,
    rd_seg,
    rd_frac,
    force_h,
    force_shift,
    energy_h,
    energy_shift
);

  `include "vmd_defs.vh"

  localparam int LANE_LAT = 11;
  localparam int OUT_W = 2 * (HORNER_W + SHIFT_W);

  input logic clk;
  input logic rst_n;
  input logic wr_en;
  input logic [SEL_W+SEG_IDX_W-1:0] wr_addr;
  input logic [SEG_W-1:0] wr_data;
  input logic rd_en;
  input logic [SEL_W-1:0] rd_sel;
  input logic [SEG_IDX_W-1:0] rd_seg;
  input logic [HORNER_T_W-1:0] rd_frac;
  input logic [HORNER_W-1:0] force_h;
  input logic [SHIFT_W-1:0] force_shift;
  input logic [HORNER_W-1:0] energy_h;
  input logic [SHIFT_W-1:0] energy_shift;

  function automatic logic [HORNER_W+SHIFT_W-1:0] cubic(input logic [CUBIC_W-1:0] word,
                                                        input logic [HORNER_T_W-1:0] t);
    longint h;
    h = longint'($signed(word[COEF3_LSB+:COEF_W]));
    for (int k = 2; k >= 0; k--) begin
      h = longint'($signed(word[k*COEF_W+:COEF_W])) + ((h * longint'({1'b0, t})) >>> HORNER_T_W);
      h = longint'($signed(h[HORNER_W-1:0]));
    end
    return {word[SHIFT_LSB+:SHIFT_W], h[HORNER_W-1:0]};
  endfunction

  // Table as written
  logic [SEG_W-1:0] shadow[logic [SEL_W+SEG_IDX_W-1:0]];
  always @(posedge clk) if (wr_en === 1'b1) shadow[wr_addr] = wr_data;

  // Expected results as a ring of LANE_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now. A lane that does not look up
  // returns zero cubics, which a zero word also gives.
  logic [OUT_W-1:0] expect_ring[LANE_LAT];
  logic             known_ring [LANE_LAT];
  int               slot;
  always @(posedge clk) begin
    logic [SEL_W+SEG_IDX_W-1:0] addr;
    logic [          SEG_W-1:0] word;
    addr = {rd_sel, rd_seg};
    word = '0;
    known_ring[slot]  <= !$isunknown({rd_en, rd_frac});
    expect_ring[slot] <= '0;
    if (rd_en === 1'b1) begin
      if (!$isunknown(addr) && shadow.exists(addr)) word = shadow[addr];
      else known_ring[slot] <= 1'b0;
      expect_ring[slot] <= {
        cubic(word[CUBIC_W+:CUBIC_W], rd_frac), cubic(word[0+:CUBIC_W], rd_frac)
      };
    end
    // Lookups in flight at a reset are dropped by the pipeline.
    if (!rst_n) known_ring[slot] <= 1'b0;
    slot <= slot == LANE_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset, and since the reset was last other than high. A
  // lookup is dropped by every reset cycle that it meets in flight.
  int age;
  int held;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < LANE_LAT) age <= age + 1;
    if (rst_n !== 1'b1) held <= 0;
    else if (held < LANE_LAT) held <= held + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic result_due;
  logic result_match;
  assign result_due   = age >= LANE_LAT && held >= LANE_LAT - 1 && known_ring[slot] === 1'b1;
  assign result_match = {energy_shift, energy_h, force_shift, force_h} == expect_ring[slot];

  default clocking cb @(posedge clk);
  endclocking

  // The lane has no reset, so unknown strobes before the first reset are
  // not counted.
  a_no_collision :
  assert property (!(wr_en === 1'b1 && rd_en === 1'b1));
  a_result :
  assert property (disable iff (!rst_n) result_due |-> result_match);

endmodule
