// ============================================================================
// vmd_ram_1r1w_chk.sv : assertions for the one-read one-write RAM wrapper
// ============================================================================

module vmd_ram_1r1w_chk #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 147,
    parameter ADDR_W = 9
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  initial begin
    a_addr_width :
    assert (DEPTH >= 1 && (DEPTH - 1) >> ADDR_W == 0)
    else $error("vmd_ram_1r1w: DEPTH %0d does not fit ADDR_W %0d", DEPTH, ADDR_W);
  end

  default clocking cb @(posedge clk);
  endclocking

  a_read_known :
  assert property (rd_en |-> !$isunknown(rd_addr));
  a_write_known :
  assert property (wr_en |-> !$isunknown(wr_addr));
  a_read_range :
  assert property (rd_en |-> int'(rd_addr) < DEPTH);
  a_write_range :
  assert property (wr_en |-> int'(wr_addr) < DEPTH);

  // Rows written so far
  logic [DEPTH-1:0] written = '0;

  always @(posedge clk) begin
    if (wr_en && !$isunknown(wr_addr) && int'(wr_addr) < DEPTH) begin
      written[wr_addr] <= 1'b1;
    end
  end

  // Read data is defined in the cycle after a read of a written row, also when
  // the same row is written in the read cycle. In every other cycle it is
  // undefined, and users must not sample it.
  a_read_defined :
  assert property (rd_en && written[rd_addr] |=> !$isunknown(rd_data));

  c_collision :
  cover property (rd_en && wr_en && rd_addr == wr_addr);

endmodule
