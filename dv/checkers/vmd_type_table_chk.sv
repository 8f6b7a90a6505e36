// ============================================================================
// vmd_type_table_chk.sv : type-pair coefficients against a shadow table
// ============================================================================

module vmd_type_table_chk (
    clk,
    rst_n,
    wr_en,
    wr_index,
    wr_data,
    rd_en,
    type_a,
    type_b,
    ntypes,
    c6,
    c12,
    ram_read
);

  `include "vmd_defs.vh"

  localparam int TYPE_LAT = 5;

  input logic clk;
  input logic rst_n;
  input logic wr_en;
  input logic [TYPE_IDX_W-1:0] wr_index;
  input logic [TYPE_ENTRY_W-1:0] wr_data;
  input logic rd_en;
  input logic [TYPE_W-1:0] type_a;
  input logic [TYPE_W-1:0] type_b;
  input logic [NTYPES_W-1:0] ntypes;
  input logic [COEF_K_W-1:0] c6;
  input logic [COEF_K_W-1:0] c12;
  input logic ram_read;

  logic [TYPE_ENTRY_W-1:0] shadow[int];
  always @(posedge clk) if (wr_en === 1'b1) shadow[int'(wr_index)] = wr_data;

  // Expected entries as a ring of TYPE_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now. A pair with its larger type
  // not loaded, or no lookup, gives zero.
  logic [TYPE_ENTRY_W-1:0] expect_ring[TYPE_LAT];
  logic                    known_ring [TYPE_LAT];
  int                      slot;
  always @(posedge clk) begin
    int low;
    int high;
    int index;
    low   = int'(type_a < type_b ? type_a : type_b);
    high  = int'(type_a < type_b ? type_b : type_a);
    index = high * (high + 1) / 2 + low;
    expect_ring[slot] <= '0;
    known_ring[slot]  <= !$isunknown(rd_en);
    if (rd_en === 1'b1) begin
      if ($isunknown({type_a, type_b, ntypes})) known_ring[slot] <= 1'b0;
      else if (high < int'(ntypes)) begin
        if (shadow.exists(index)) expect_ring[slot] <= shadow[index];
        else known_ring[slot] <= 1'b0;
      end
    end
    // Lookups in flight at a reset are dropped by the pipeline.
    if (!rst_n) known_ring[slot] <= 1'b0;
    slot <= slot == TYPE_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset, and since the reset was last other than high. A
  // lookup is dropped by every reset cycle that it meets in flight.
  int age;
  int held;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < TYPE_LAT) age <= age + 1;
    if (rst_n !== 1'b1) held <= 0;
    else if (held < TYPE_LAT) held <= held + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic entry_due;
  logic entry_match;
  assign entry_due   = age >= TYPE_LAT && held >= TYPE_LAT - 1 && known_ring[slot] === 1'b1;
  assign entry_match = {c12, c6} == expect_ring[slot];

  default clocking cb @(posedge clk);
  endclocking

  // The table has no reset, so unknown strobes before the first reset are
  // not counted.
  a_write_range :
  assert property (wr_en === 1'b1 |-> int'(wr_index) < TYPE_ENTRIES);
  a_no_collision :
  assert property (!(wr_en === 1'b1 && ram_read === 1'b1));
  a_entry :
  assert property (disable iff (!rst_n) entry_due |-> entry_match);

endmodule
