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

  // A pair with its larger type not loaded, or no lookup, gives zero.
  logic [TYPE_ENTRY_W-1:0] expect_q[TYPE_LAT];
  logic                    known_q [TYPE_LAT];
  always @(posedge clk) begin
    int low;
    int high;
    int index;
    low   = int'(type_a < type_b ? type_a : type_b);
    high  = int'(type_a < type_b ? type_b : type_a);
    index = high * (high + 1) / 2 + low;
    expect_q[0] <= '0;
    known_q[0]  <= !$isunknown(rd_en);
    if (rd_en === 1'b1) begin
      if ($isunknown({type_a, type_b, ntypes})) known_q[0] <= 1'b0;
      else if (high < int'(ntypes)) begin
        if (shadow.exists(index)) expect_q[0] <= shadow[index];
        else known_q[0] <= 1'b0;
      end
    end
    for (int k = 1; k < TYPE_LAT; k++) begin
      expect_q[k] <= expect_q[k-1];
      known_q[k]  <= known_q[k-1] && rst_n;
    end
    // Lookups in flight at a reset are dropped by the pipeline.
    if (!rst_n) known_q[0] <= 1'b0;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < TYPE_LAT) age <= age + 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  // The table has no reset, so unknown strobes before the first reset are
  // not counted.
  a_write_range :
  assert property (wr_en === 1'b1 |-> int'(wr_index) < TYPE_ENTRIES);
  a_no_collision :
  assert property (!(wr_en === 1'b1 && ram_read === 1'b1));
  a_entry :
  assert property (disable iff (!rst_n) age >= TYPE_LAT && known_q[TYPE_LAT-1] === 1'b1 |->
                   {c12, c6} == expect_q[TYPE_LAT-1]);

endmodule
