// ============================================================================
// vmd_pipe_delay_chk.sv : delay line output against its input history
// ============================================================================

module vmd_pipe_delay_chk #(
    parameter WIDTH  = 1,
    parameter STAGES = 1,
    parameter RESET  = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_rst_n,
    input logic [WIDTH-1:0] in_data,
    input logic [WIDTH-1:0] out_data
);

  // Cycles since reset. A line without a reset of its own counts from the
  // reset of the force pipeline around it.
  logic line_reset;
  assign line_reset = !pipe_rst_n || (RESET != 0 && !rst_n);

  int filled;
  always @(posedge clk) begin
    if (line_reset) filled <= 0;
    else if (filled < STAGES) filled <= filled + 1;
  end

  // Input history as a ring of STAGES entries, so that one entry is written
  // a cycle. The entry at the write slot holds the input of STAGES cycles ago.
  logic [WIDTH-1:0] history[STAGES];
  int               slot;
  always @(posedge clk) begin
    history[slot] <= in_data;
    slot <= slot == STAGES - 1 ? 0 : slot + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic out_zero;
  logic history_due;
  logic history_match;
  assign out_zero      = out_data == '0;
  assign history_due   = filled >= STAGES && !$isunknown(history[slot]);
  assign history_match = out_data == history[slot];

  default clocking cb @(posedge clk);
  endclocking

  initial begin
    a_stages :
    assert (STAGES >= 1)
    else $error("vmd_pipe_delay: STAGES %0d", STAGES);
  end

  // A reset line clears on reset, and the first outputs after it are zero.
  if (RESET != 0) begin : g_reset
    a_reset_clear :
    assert property (!rst_n |=> out_zero);
    a_fill :
    assert property (disable iff (!rst_n) filled < STAGES |-> out_zero);
  end

  a_history :
  assert property (disable iff (line_reset) history_due |-> history_match);

endmodule
