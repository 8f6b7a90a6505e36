// ============================================================================
// vmd_pipe_acc64_chk.sv : sliced 64-bit sum against a plain sum
// ============================================================================

module vmd_pipe_acc64_chk (
    clk,
    rst_n,
    clear,
    add,
    add_neg,
    add_value,
    sum,
    high_op,
    carry
);

  `include "vmd_defs.vh"

  localparam int S = ENERGY_W / 2;

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic add;
  input logic add_neg;
  input logic [ENERGY_W-1:0] add_value;
  input logic [ENERGY_W-1:0] sum;
  input logic [S-1:0] high_op;
  input logic carry;

  // Plain sum of every input since reset or clear
  logic [ENERGY_W-1:0] model;
  always @(posedge clk) begin
    if (!rst_n || clear) model <= '0;
    else if (add) model <= add_neg ? model - add_value : model + add_value;
  end

  // The registers and what they still owe the high slice make the sum.
  logic [ENERGY_W-1:0] resolved;
  assign resolved = sum + {high_op, {S{1'b0}}} + {{(S - 1) {1'b0}}, carry, {S{1'b0}}};

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic cleared;
  logic input_known;
  logic quiet;
  logic sum_match;
  logic settled_match;
  assign cleared       = sum == '0 && high_op == '0 && !carry;
  assign input_known   = !$isunknown({add_neg, add_value});
  assign quiet         = !add && !clear;
  assign sum_match     = resolved == model;
  assign settled_match = sum == model;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_reset_clear :
  assert property (@(posedge clk) !rst_n |=> cleared);
  a_control_known :
  assert property (!$isunknown({clear, add}));
  a_input_known :
  assert property (add |-> input_known);
  a_sum :
  assert property (sum_match);
  a_settled :
  assert property (quiet ##1 quiet |-> settled_match);

endmodule
