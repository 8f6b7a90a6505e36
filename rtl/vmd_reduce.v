// ============================================================================
// vmd_reduce.v : energy and virial totals
// ============================================================================

// The totals are held as 32-bit low and high slices. The carry out of a low
// slice is added into its high slice one cycle later, so the totals are exact
// once a final cycle with no new partial has passed.
module vmd_reduce (
    clk,
    rst_n,
    part_energy,
    part_virial,
    part_clear,
    reduce_collect,
    reduce_clear,
    reduce_busy,
    trailer,
    energy_total
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam SUMS = 1 + VIRIAL_N;
  localparam SLICE_W = ENERGY_W / 2;
  localparam SUMS_W = SUMS * ENERGY_W;
  localparam integer LAST_PIPE = NUM_PIPES - 1;

  input wire clk;
  input wire rst_n;
  input wire [NUM_PIPES*ENERGY_W-1:0] part_energy;
  input wire [NUM_PIPES*VIRIAL_N*ENERGY_W-1:0] part_virial;
  output wire part_clear;
  input wire reduce_collect;
  input wire reduce_clear;
  output wire reduce_busy;
  output wire [TRAILER_W-1:0] trailer;
  output wire [ENERGY_W-1:0] energy_total;

  // ==========================================================================
  // Pipeline walk
  // ==========================================================================

  reg read_busy_reg;
  reg [PIPE_IDX_W-1:0] pipe_idx_reg;
  reg pick_valid_reg;
  reg [SUMS_W-1:0] pick_reg;
  reg flush_reg;
  reg part_clear_reg;

  // Energy first, then the six virial components
  wire [SUMS_W-1:0] pipe_partials = {
    part_virial[pipe_idx_reg*VIRIAL_N*ENERGY_W+:VIRIAL_N*ENERGY_W],
    part_energy[pipe_idx_reg*ENERGY_W+:ENERGY_W]
  };
  wire last_pipe = (pipe_idx_reg == LAST_PIPE[PIPE_IDX_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= 1'b0;
      pipe_idx_reg   <= {PIPE_IDX_W{1'b0}};
      pick_valid_reg <= 1'b0;
      pick_reg       <= {SUMS_W{1'b0}};
      flush_reg      <= 1'b0;
      part_clear_reg <= 1'b0;
    end else if (reduce_clear) begin
      read_busy_reg  <= 1'b0;
      pipe_idx_reg   <= {PIPE_IDX_W{1'b0}};
      pick_valid_reg <= 1'b0;
      pick_reg       <= {SUMS_W{1'b0}};
      flush_reg      <= 1'b0;
      part_clear_reg <= 1'b1;
    end else begin
      pick_valid_reg <= read_busy_reg;
      pick_reg       <= {SUMS_W{1'b0}};
      flush_reg      <= pick_valid_reg && !read_busy_reg;
      part_clear_reg <= pick_valid_reg && !read_busy_reg;
      if (read_busy_reg) begin
        pick_reg     <= pipe_partials;
        pipe_idx_reg <= pipe_idx_reg + 1'b1;
        if (last_pipe) begin
          read_busy_reg <= 1'b0;
          pipe_idx_reg  <= {PIPE_IDX_W{1'b0}};
        end
      end else if (reduce_collect && !reduce_busy) begin
        read_busy_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Totals
  // ==========================================================================

  reg     [SUMS*SLICE_W-1:0] low_reg;
  reg     [SUMS*SLICE_W-1:0] low_next;
  reg     [SUMS*SLICE_W-1:0] high_reg;
  reg     [SUMS*SLICE_W-1:0] high_next;
  reg     [        SUMS-1:0] carry_reg;
  reg     [        SUMS-1:0] carry_next;
  reg     [     SLICE_W-1:0] add_low;
  reg     [     SLICE_W-1:0] add_high;
  integer                    sum;

  // The pick register is zero in every cycle without a partial, so the
  // adders take it ungated and the valid bit stays off the carry path.
  always @(*) begin
    for (sum = 0; sum < SUMS; sum = sum + 1) begin
      add_low = pick_reg[sum*ENERGY_W+:SLICE_W];
      add_high = pick_reg[sum*ENERGY_W+SLICE_W+:SLICE_W];
      {carry_next[sum], low_next[sum*SLICE_W+:SLICE_W]} =
          {1'b0, low_reg[sum*SLICE_W+:SLICE_W]} + {1'b0, add_low};
      high_next[sum*SLICE_W+:SLICE_W] = high_reg[sum*SLICE_W+:SLICE_W] + add_high +
          {{(SLICE_W - 1) {1'b0}}, carry_reg[sum]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reduce_clear) begin
      low_reg   <= {(SUMS * SLICE_W) {1'b0}};
      high_reg  <= {(SUMS * SLICE_W) {1'b0}};
      carry_reg <= {SUMS{1'b0}};
    end else begin
      low_reg   <= low_next;
      high_reg  <= high_next;
      carry_reg <= carry_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  genvar total;
  wire [SUMS_W-1:0] totals;

  generate
    for (total = 0; total < SUMS; total = total + 1) begin : g_total
      assign totals[total*ENERGY_W+:ENERGY_W] = {
        high_reg[total*SLICE_W+:SLICE_W], low_reg[total*SLICE_W+:SLICE_W]
      };
    end
  endgenerate

  assign trailer      = {{(TRAILER_W - SUMS_W) {1'b0}}, totals};
  assign energy_total = totals[0+:ENERGY_W];
  assign reduce_busy  = read_busy_reg || pick_valid_reg || flush_reg;
  assign part_clear   = part_clear_reg;

endmodule
