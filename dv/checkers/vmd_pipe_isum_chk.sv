// ============================================================================
// vmd_pipe_isum_chk.sv : local i sums against exact 48-bit sums
// ============================================================================

module vmd_pipe_isum_chk (
    clk,
    rst_n,
    in_pair,
    in_end,
    in_tag,
    in_atom,
    magnitude,
    negative,
    saturated,
    push_valid,
    push_con
);

  `include "vmd_defs.vh"

  localparam int ISUM_LAT = 2;
  localparam int M_W = FORCE_W - 1;

  input logic clk;
  input logic rst_n;
  input logic in_pair;
  input logic in_end;
  input logic in_tag;
  input logic [ATOM_W-1:0] in_atom;
  input logic [3*M_W-1:0] magnitude;
  input logic [2:0] negative;
  input logic [2:0] saturated;
  input logic push_valid;
  input logic [CON_W-1:0] push_con;

  // Sums of both tags, added in input order with the overflow rule
  longint             sum     [       2] [3];
  logic               flag    [       2] [3];
  logic   [CON_W-1:0] expect_q[ISUM_LAT];
  logic               push_q  [ISUM_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 2; t++) begin
        for (int a = 0; a < 3; a++) begin
          sum[t][a]  = 0;
          flag[t][a] = 1'b0;
        end
      end
      for (int k = 0; k < ISUM_LAT; k++) push_q[k] <= 1'b0;
    end else begin
      for (int k = 1; k < ISUM_LAT; k++) begin
        push_q[k]   <= push_q[k-1];
        expect_q[k] <= expect_q[k-1];
      end
      if (in_pair) begin
        for (int a = 0; a < 3; a++) begin
          longint force_value;
          longint exact;
          force_value = longint'(magnitude[a*M_W+:M_W]);
          if (negative[a]) force_value = -force_value;
          exact = sum[in_tag][a] + force_value;
          if (exact >= (longint'(1) <<< (FORCE_W - 1)) || exact < -(longint'(1) <<< (FORCE_W - 1))
              || saturated[a])
            flag[in_tag][a] = 1'b1;
          sum[in_tag][a] = (exact <<< (64 - FORCE_W)) >>> (64 - FORCE_W);
        end
      end
      push_q[0] <= in_end;
      if (in_end) begin
        logic [CON_W-1:0] con;
        con = '0;
        con[CON_ATOM_LSB+:ATOM_W] = in_atom;
        for (int a = 0; a < 3; a++) begin
          con[CON_FX_LSB+a*FORCE_W+:FORCE_W] = sum[in_tag][a][FORCE_W-1:0];
          con[CON_FLAGS_LSB+a] = flag[in_tag][a];
          sum[in_tag][a] = 0;
          flag[in_tag][a] = 1'b0;
        end
        expect_q[0] <= con;
      end
    end
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic input_known;
  logic push_match;
  assign input_known = !$isunknown({magnitude, negative, saturated});
  assign push_match  = push_con == expect_q[ISUM_LAT-1];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown({in_pair, in_end}));
  a_tag_known :
  assert property (in_pair || in_end |-> !$isunknown(in_tag));
  a_input_known :
  assert property (in_pair |-> input_known);
  a_push :
  assert property (push_valid == push_q[ISUM_LAT-1]);
  a_push_con :
  assert property (push_valid |-> push_match);

endmodule
