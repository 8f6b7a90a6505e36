// ============================================================================
// vmd_pipe_groups.v : per-group Lennard-Jones and Coulomb energy sums
// ============================================================================

// A pair's low halves arrive with its one-hot add_pair, and its high halves
// one cycle later. A clear zeroes what a sum held, and an addend arriving in
// the same cycle still lands on the cleared sum, so no energy is lost.
module vmd_pipe_groups (
    clk,
    rst_n,
    add_pair,
    lj_low,
    coulomb_low,
    lj_high,
    coulomb_high,
    group_sel,
    group_rd_clear,
    group_clear,
    group_value
);

  `include "vmd_defs.vh"

  parameter SLICE_W = ENERGY_W / 2;

  localparam SUM_W = 2 * SLICE_W;

  input wire clk;
  input wire rst_n;

  // Addends
  input wire [GROUP_PAIRS-1:0] add_pair;
  input wire [SLICE_W-1:0] lj_low;
  input wire [SLICE_W-1:0] coulomb_low;
  input wire [SLICE_W-1:0] lj_high;
  input wire [SLICE_W-1:0] coulomb_high;

  // Read port
  input wire [GROUP_SUM_W-1:0] group_sel;
  input wire group_rd_clear;
  input wire group_clear;
  output wire [SUM_W-1:0] group_value;

  // ==========================================================================
  // Clears and the high-slice pair
  // ==========================================================================
  wire [GROUP_SUMS-1:0] sum_clear;

  genvar s;
  generate
    for (s = 0; s < GROUP_SUMS; s = s + 1) begin : g_clear
      localparam [GROUP_SUM_W-1:0] INDEX = s;
      assign sum_clear[s] = group_clear || (group_rd_clear && group_sel == INDEX);
    end
  endgenerate

  reg [GROUP_PAIRS-1:0] high_pair_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      high_pair_reg <= {GROUP_PAIRS{1'b0}};
    end else begin
      high_pair_reg <= add_pair;
    end
  end

  // ==========================================================================
  // Slice loops, Lennard-Jones (energy 0) and Coulomb (energy 1)
  // ==========================================================================
  wire [GROUP_SUMS*SUM_W-1:0] sums;

  genvar e;
  genvar k;
  generate
    for (e = 0; e < 2; e = e + 1) begin : g_energy
      wire    [            SLICE_W-1:0] low_in = (e == 0) ? lj_low : coulomb_low;
      wire    [            SLICE_W-1:0] high_in = (e == 0) ? lj_high : coulomb_high;
      wire    [        GROUP_PAIRS-1:0] clear;
      wire    [GROUP_PAIRS*SLICE_W-1:0] low_all;
      wire    [GROUP_PAIRS*SLICE_W-1:0] high_all;

      // Ten-way selections
      reg     [            SLICE_W-1:0] low_sel;
      reg     [            SLICE_W-1:0] high_sel;
      integer                           j;
      always @(*) begin
        low_sel  = {SLICE_W{1'b0}};
        high_sel = {SLICE_W{1'b0}};
        for (j = 0; j < GROUP_PAIRS; j = j + 1) begin
          low_sel  = low_sel | (low_all[j*SLICE_W+:SLICE_W] & {SLICE_W{add_pair[j]}});
          high_sel = high_sel | (high_all[j*SLICE_W+:SLICE_W] & {SLICE_W{high_pair_reg[j]}});
        end
      end

      // Adds. Without a pair the low total is the bare input, which never
      // carries, so the carry needs no enable.
      reg carry_reg;
      wire [SLICE_W:0] low_total = {1'b0, low_sel} + {1'b0, low_in};
      wire [SLICE_W-1:0] high_total = high_sel + high_in + {{(SLICE_W - 1) {1'b0}}, carry_reg};
      wire [SLICE_W-1:0] high_fresh = high_in + {{(SLICE_W - 1) {1'b0}}, carry_reg};
      wire low_cleared = |(add_pair & clear);

      always @(posedge clk) begin
        if (!rst_n) begin
          carry_reg <= 1'b0;
        end else begin
          carry_reg <= low_total[SLICE_W] && !low_cleared;
        end
      end

      // Sums with their write decodes
      for (k = 0; k < GROUP_PAIRS; k = k + 1) begin : g_sum
        reg [SLICE_W-1:0] low_reg;
        reg [SLICE_W-1:0] high_reg;

        assign clear[k] = sum_clear[2*k+e];

        always @(posedge clk) begin
          if (!rst_n) begin
            low_reg <= {SLICE_W{1'b0}};
          end else if (add_pair[k]) begin
            low_reg <= clear[k] ? low_in : low_total[SLICE_W-1:0];
          end else if (clear[k]) begin
            low_reg <= {SLICE_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            high_reg <= {SLICE_W{1'b0}};
          end else if (high_pair_reg[k]) begin
            high_reg <= clear[k] ? high_fresh : high_total;
          end else if (clear[k]) begin
            high_reg <= {SLICE_W{1'b0}};
          end
        end

        assign low_all[k*SLICE_W+:SLICE_W]  = low_reg;
        assign high_all[k*SLICE_W+:SLICE_W] = high_reg;
        assign sums[(2*k+e)*SUM_W+:SUM_W]   = {high_reg, low_reg};
      end
    end
  endgenerate

  // ==========================================================================
  // Read port
  // ==========================================================================
  reg [SUM_W-1:0] read_value;
  integer r;
  always @(*) begin
    read_value = {SUM_W{1'b0}};
    for (r = 0; r < GROUP_SUMS; r = r + 1) begin
      if (group_sel == r[GROUP_SUM_W-1:0]) begin
        read_value = sums[r*SUM_W+:SUM_W];
      end
    end
  end

  reg [SUM_W-1:0] group_value_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      group_value_reg <= {SUM_W{1'b0}};
    end else begin
      group_value_reg <= read_value;
    end
  end

  assign group_value = group_value_reg;

endmodule
