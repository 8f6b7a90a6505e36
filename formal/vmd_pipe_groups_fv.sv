// ============================================================================
// vmd_pipe_groups_fv.sv : proof harness for the group sums
// ============================================================================

module vmd_pipe_groups_fv (
    clk,
    rst_n,
    add_pair,
    lj_low,
    coulomb_low,
    lj_high,
    coulomb_high,
    group_sel,
    group_rd_clear,
    group_clear
);

  `include "vmd_defs.vh"

`ifdef FV_SLICE_W
  localparam S = `FV_SLICE_W;
`else
  localparam S = ENERGY_W / 2;
`endif
  localparam SUM_W = 2 * S;

  input logic clk;
  input logic rst_n;
  input logic [GROUP_PAIRS-1:0] add_pair;
  input logic [S-1:0] lj_low;
  input logic [S-1:0] coulomb_low;
  input logic [S-1:0] lj_high;
  input logic [S-1:0] coulomb_high;
  input logic [GROUP_SUM_W-1:0] group_sel;
  input logic group_rd_clear;
  input logic group_clear;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [SUM_W-1:0] group_value;

  vmd_pipe_groups #(
      .SLICE_W(S)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_pair      (add_pair),
      .lj_low        (lj_low),
      .coulomb_low   (coulomb_low),
      .lj_high       (lj_high),
      .coulomb_high  (coulomb_high),
      .group_sel     (group_sel),
      .group_rd_clear(group_rd_clear),
      .group_clear   (group_clear),
      .group_value   (group_value)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The proof starts in reset. At most one group pair adds in a cycle. For
  // the total, the engine clears every sum only with no pair in the group
  // path, so a clear-all starts the reference again from zero. The sums task
  // lets clears meet adds freely.
  logic                   init_reg = 1'b1;
  logic [GROUP_PAIRS-1:0] add_q;

  always_ff @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always_comb begin
    if (init_reg) assume (!rst_n);
    assume ((add_pair & (add_pair - 1'b1)) == '0);
`ifdef FV_TOTAL
    if (group_clear) assume (add_pair == '0 && add_q == '0);
`endif
  end

  // ==========================================================================
  // Reference sums
  // ==========================================================================
  // One reference per energy adds every low half in its pair's cycle and
  // every high half in the next. A read with clear takes away the value that
  // the read port returns in the following cycle.
  // Packed, so that no register array becomes a memory in the proof.
  logic                  read_clear_q;
  logic                  read_energy_q;
  logic [1:0][SUM_W-1:0] reference_reg;
  logic [1:0][SUM_W-1:0] reference;
  logic [1:0][SUM_W-1:0] held;
  logic [1:0][SUM_W-1:0] pending;
  logic [1:0][    S-1:0] low_in;
  logic [1:0][    S-1:0] high_in;

  assign low_in[0]  = lj_low;
  assign low_in[1]  = coulomb_low;
  assign high_in[0] = lj_high;
  assign high_in[1] = coulomb_high;

  // Carries that the high slices still owe
  assign pending[0] = u_dut.g_energy[0].carry_reg ? SUM_W'(1) << S : '0;
  assign pending[1] = u_dut.g_energy[1].carry_reg ? SUM_W'(1) << S : '0;

  // Every sum with the carry owed to it, and its own reference, which takes
  // the addends of its group pair and loses what a clear takes away
  logic [GROUP_SUMS-1:0][SUM_W-1:0] resolved;
  logic [GROUP_SUMS-1:0][SUM_W-1:0] own_reg;
  logic [GROUP_SUMS-1:0]            own_match;

  always_comb begin
    for (int s = 0; s < GROUP_SUMS; s++) begin
      resolved[s]  = u_dut.sums[s*SUM_W+:SUM_W] + (add_q[s/2] ? pending[s%2] : '0);
      own_match[s] = resolved[s] == own_reg[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < GROUP_SUMS; s++) begin
      if (!rst_n) begin
        own_reg[s] <= '0;
      end else begin
        own_reg[s] <= own_reg[s] -
            (u_dut.sum_clear[s] ? u_dut.sums[s*SUM_W+:SUM_W] : '0) +
            (add_pair[s/2] ? SUM_W'(low_in[s%2]) : '0) +
            (add_q[s/2] ? {high_in[s%2], {S{1'b0}}} : '0);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      held[e] = '0;
      for (int k = 0; k < GROUP_PAIRS; k++) begin
        held[e] = held[e] + u_dut.sums[(2*k+e)*SUM_W+:SUM_W];
      end
      reference[e] = reference_reg[e];
      if (read_clear_q && read_energy_q == e[0]) reference[e] = reference[e] - group_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_q            <= '0;
      read_clear_q     <= 1'b0;
      read_energy_q    <= 1'b0;
      reference_reg[0] <= '0;
      reference_reg[1] <= '0;
    end else begin
      add_q         <= add_pair;
      read_clear_q  <= group_rd_clear && !group_clear && int'(group_sel) < GROUP_SUMS;
      read_energy_q <= group_sel[0];
      for (int e = 0; e < 2; e++) begin
        if (group_clear) begin
          reference_reg[e] <= '0;
        end else begin
          reference_reg[e] <= reference[e] + (add_pair != '0 ? SUM_W'(low_in[e]) : '0) +
              (add_q != '0 ? {high_in[e], {S{1'b0}}} : '0);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Every sum equals its own reference, in every cycle
  a_sums :
  assert property (@(posedge clk) !rst_n || own_match == '1);

`ifdef FV_TOTAL
  // The ten sums of each energy and the carry they still owe equal the
  // reference in every cycle, and the sums alone equal it once no pair is in
  // the group path.
  a_lj_total :
  assert property (@(posedge clk) !rst_n || held[0] + pending[0] == reference[0]);
  a_coulomb_total :
  assert property (@(posedge clk) !rst_n || held[1] + pending[1] == reference[1]);
  a_lj_settled :
  assert property (@(posedge clk) !rst_n || add_q != '0 || held[0] == reference[0]);
  a_coulomb_settled :
  assert property (@(posedge clk) !rst_n || add_q != '0 || held[1] == reference[1]);
`endif

  // Each high slice works on the one pair that the low slice took one cycle
  // before, and owes a carry only to that pair
  a_high_one_pair :
  assert property (@(posedge clk) !rst_n || (add_q & (add_q - 1'b1)) == '0);
  a_high_pair :
  assert property (@(posedge clk) !rst_n || u_dut.high_pair_reg == add_q);
  a_lj_carry_owed :
  assert property (@(posedge clk) !rst_n || !u_dut.g_energy[0].carry_reg || add_q != '0);
  a_coulomb_carry_owed :
  assert property (@(posedge clk) !rst_n || !u_dut.g_energy[1].carry_reg || add_q != '0);

  // Same pair twice, a carry, a read with clear of a nonzero sum while a pair
  // adds, and a clear-all of nonzero sums
  c_same_pair :
  cover property (@(posedge clk) rst_n && add_pair != '0 && add_pair == add_q);
  c_carry :
  cover property (@(posedge clk) rst_n && u_dut.g_energy[0].carry_reg);
  c_read_clear_adding :
  cover property (@(posedge clk) rst_n && read_clear_q && group_value != '0 && add_q != '0);
  c_clear_all :
  cover property (@(posedge clk) rst_n && group_clear && held[0] != '0 && held[1] != '0);

endmodule
