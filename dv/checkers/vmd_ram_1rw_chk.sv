// ============================================================================
// vmd_ram_1rw_chk.sv : assertions for the single-port RAM wrapper
// ============================================================================

module vmd_ram_1rw_chk #(
    parameter DEPTH  = 512,
    parameter WIDTH  = 128,
    parameter ADDR_W = 9
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] rdata
);

  initial begin
    a_addr_width :
    assert (DEPTH >= 1 && (DEPTH - 1) >> ADDR_W == 0)
    else $error("vmd_ram_1rw: DEPTH %0d does not fit ADDR_W %0d", DEPTH, ADDR_W);
  end

  default clocking cb @(posedge clk);
  endclocking

  a_control_known :
  assert property (en |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (en |-> int'(addr) < DEPTH);

  // Rows written so far
  logic [DEPTH-1:0] written = '0;

  always @(posedge clk) begin
    if (en && we && !$isunknown(addr) && int'(addr) < DEPTH) begin
      written[addr] <= 1'b1;
    end
  end

  // Read data is defined in the cycle after a read of a written row. In every
  // other cycle it is undefined, and users must not sample it.
  a_read_defined :
  assert property (en && !we && written[addr] |=> !$isunknown(rdata));

endmodule
