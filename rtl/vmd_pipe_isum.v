// ============================================================================
// vmd_pipe_isum.v : local force sums of the two open i-lists
// ============================================================================

// Each component is held as a 32-bit low slice, a 16-bit high slice and the
// carry out of the low slice that the high slice has not taken yet. The
// overflow of the exact 48-bit sum is found in the cycle of the add and joins
// the sticky flag a cycle later, so the flags follow every partial sum in list
// order.
module vmd_pipe_isum (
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

  input wire clk;
  input wire rst_n;
  input wire in_pair;
  input wire in_end;
  input wire in_tag;
  input wire [ATOM_W-1:0] in_atom;
  input wire [3*(FORCE_W-1)-1:0] magnitude;
  input wire [2:0] negative;
  input wire [2:0] saturated;
  output wire push_valid;
  output wire [CON_W-1:0] push_con;

  localparam M_W = FORCE_W - 1;
  localparam S = 32;
  localparam HI_W = FORCE_W - S;
  localparam G_W = HI_W + 2;

  localparam [G_W-1:0] HI_MAX = {3'b000, {(HI_W - 1) {1'b1}}};
  localparam [G_W-1:0] HI_MIN = {3'b111, {(HI_W - 1) {1'b0}}};
  localparam [G_W-1:0] HI_MIN_LESS1 = HI_MIN - 1'b1;
  localparam [G_W-1:0] HI_MAX_LESS1 = HI_MAX - 1'b1;

  // ==========================================================================
  // Sums
  // ==========================================================================
  reg  [          1:0] restart_reg;
  reg  [   ATOM_W-1:0] end_atom_reg;
  wire [6*FORCE_W-1:0] total;
  wire [          5:0] total_flags;

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_reg <= 2'b00;
    end else begin
      restart_reg[0] <= in_end && !in_tag;
      restart_reg[1] <= in_end && in_tag;
    end
  end

  always @(posedge clk) begin
    if (in_end) begin
      end_atom_reg <= in_atom;
    end
  end

  genvar t;
  genvar a;
  generate
    for (t = 0; t < 2; t = t + 1) begin : g_tag
      wire add = in_pair && (in_tag == t);

      for (a = 0; a < 3; a = a + 1) begin : g_axis
        reg [S-1:0] low_reg;
        reg [HI_W-1:0] high_reg;
        reg carry_reg;
        reg flag_reg;

        // A closed sum restarts from zero in the cycle after its list end.
        wire [S-1:0] base_low = restart_reg[t] ? {S{1'b0}} : low_reg;
        wire [HI_W-1:0] base_high = restart_reg[t] ? {HI_W{1'b0}} : high_reg;
        wire base_carry = !restart_reg[t] && carry_reg;
        wire base_flag = !restart_reg[t] && flag_reg;

        // Contribution: -f is ~f + 1, the +1 entering the low slice
        wire [M_W-1:0] mag = magnitude[a*M_W+:M_W];
        wire neg = add && negative[a];
        wire [M_W:0] op_plain = add ? {1'b0, mag} : {(M_W + 1) {1'b0}};
        wire [M_W:0] op = neg ? ~op_plain : op_plain;

        wire [S:0] low_sum = {1'b0, base_low} + {1'b0, op[S-1:0]} + {{S{1'b0}}, neg};

        // High slice, one bit wider on each side, with the pending carry.
        // When that carry wraps 0x7FFF the wider sum reads 2^16 too high.
        wire [ G_W-1:0] high_sum = {{2{base_high[HI_W-1]}}, base_high} +
            {{2{op[M_W]}}, op[M_W:S]} + {{(G_W - 1) {1'b0}}, base_carry};
        wire wrap_fix = base_carry && (base_high == HI_MAX[HI_W-1:0]);
        wire [G_W-1:0] high_exact = high_sum - {1'b0, wrap_fix, {HI_W{1'b0}}};

        // The exact 48-bit sum leaves its range when high_exact plus the new
        // low carry leaves the signed 16-bit range.
        wire over_carry0 = $signed(
            high_exact
        ) > $signed(
            HI_MAX
        ) || $signed(
            high_exact
        ) < $signed(
            HI_MIN
        );
        wire over_carry1 = $signed(
            high_exact
        ) > $signed(
            HI_MAX_LESS1
        ) || $signed(
            high_exact
        ) < $signed(
            HI_MIN_LESS1
        );
        // Both overflow terms are registered, and the registered low carry
        // picks one in the next cycle. This keeps the 32-bit add off the flag
        // path. The i total reads the pending term beside the flag.
        reg over_carry0_reg;
        reg over_carry1_reg;
        wire over_pending = carry_reg ? over_carry1_reg : over_carry0_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            low_reg         <= {S{1'b0}};
            high_reg        <= {HI_W{1'b0}};
            carry_reg       <= 1'b0;
            over_carry0_reg <= 1'b0;
            over_carry1_reg <= 1'b0;
            flag_reg        <= 1'b0;
          end else begin
            low_reg         <= low_sum[S-1:0];
            high_reg        <= high_sum[HI_W-1:0];
            carry_reg       <= low_sum[S];
            over_carry0_reg <= add && (over_carry0 || saturated[a]);
            over_carry1_reg <= add && (over_carry1 || saturated[a]);
            flag_reg        <= base_flag || (!restart_reg[t] && over_pending);
          end
        end

        assign total[(3*t+a)*FORCE_W+:FORCE_W] = {
          high_reg + {{(HI_W - 1) {1'b0}}, carry_reg}, low_reg
        };
        assign total_flags[3*t+a] = flag_reg || over_pending;
      end
    end
  endgenerate

  // ==========================================================================
  // i total
  // ==========================================================================
  wire             push_tag = restart_reg[1];
  reg              push_valid_reg;
  reg  [CON_W-1:0] push_con_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= |restart_reg;
    end
  end

  always @(posedge clk) begin
    push_con_reg <= {
      total_flags[push_tag*3+:3], total[push_tag*3*FORCE_W+:3*FORCE_W], end_atom_reg
    };
  end

  assign push_valid = push_valid_reg;
  assign push_con   = push_con_reg;

endmodule
