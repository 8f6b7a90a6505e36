// ============================================================================
// vmd_reduce.v : energy and virial totals, group sum read-out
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
    energy_total,
    part_group,
    group_sel,
    group_rd_clear,
    group_clear,
    groups_start,
    groups_clear,
    groups_abort,
    groups_busy,
    gdata_valid,
    gdata_ready,
    gdata_data
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam SUMS = 1 + VIRIAL_N;
  localparam SLICE_W = ENERGY_W / 2;
  localparam SUMS_W = SUMS * ENERGY_W;
  localparam integer LAST_PIPE = NUM_PIPES - 1;

  // Group read-out
  localparam BEAT_SLOT_W = 3;
  localparam BEAT_IDX_W = 2;
  localparam integer LAST_SUM = GROUP_SUMS - 1;
  localparam integer LAST_BEAT = GROUP_BEATS - 1;
  localparam LAST_BEAT_SLOTS = GROUP_SUMS - LAST_BEAT * SUMS_PER_BEAT;
  localparam [BEAT_W-1:0] LAST_BEAT_MASK = {
    {(BEAT_W - LAST_BEAT_SLOTS * ENERGY_W) {1'b0}}, {(LAST_BEAT_SLOTS * ENERGY_W) {1'b1}}
  };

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
  input wire [NUM_PIPES*ENERGY_W-1:0] part_group;
  output wire [GROUP_SUM_W-1:0] group_sel;
  output wire [NUM_PIPES-1:0] group_rd_clear;
  output wire group_clear;
  input wire groups_start;
  input wire groups_clear;
  input wire groups_abort;
  output wire groups_busy;
  output wire gdata_valid;
  input wire gdata_ready;
  output wire [BEAT_W-1:0] gdata_data;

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
  // Group read-out
  // ==========================================================================

  // Sum s is asked of pipeline k in one cycle (stage 0), its value comes back
  // in the next (stage 1) and is picked, the low slice is added in stage 2
  // and the high slice with the carry in stage 3. Each sum takes one cycle
  // per pipeline and the next sum follows at once. The finished sum is
  // written into the beat being assembled, and the last sum of a beat moves
  // the whole beat to the output register.
  reg                   issue_reg;
  reg                   clear_mode_reg;
  reg [GROUP_SUM_W-1:0] next_sum_reg;
  reg [ PIPE_IDX_W-1:0] next_pipe_reg;
  reg [GROUP_SUM_W-1:0] sel_reg;
  reg [  NUM_PIPES-1:0] rd_clear_reg;
  reg                   group_clear_reg;

  // Stage tags: valid, pipeline, first and last pipeline of a sum, sum
  reg                   s0_valid_reg;
  reg [ PIPE_IDX_W-1:0] s0_pipe_reg;
  reg                   s0_first_reg;
  reg                   s0_last_reg;
  reg [GROUP_SUM_W-1:0] s0_sum_reg;
  reg                   s1_valid_reg;
  reg [ PIPE_IDX_W-1:0] s1_pipe_reg;
  reg                   s1_first_reg;
  reg                   s1_last_reg;
  reg [GROUP_SUM_W-1:0] s1_sum_reg;
  reg                   s2_valid_reg;
  reg                   s2_first_reg;
  reg                   s2_last_reg;
  reg [GROUP_SUM_W-1:0] s2_sum_reg;
  reg                   s3_valid_reg;
  reg                   s3_first_reg;
  reg                   s3_last_reg;
  reg [GROUP_SUM_W-1:0] s3_sum_reg;

  // Running total and beats
  reg [   ENERGY_W-1:0] group_pick_reg;
  reg [    SLICE_W-1:0] group_low_reg;
  reg [    SLICE_W-1:0] group_high_reg;
  reg [    SLICE_W-1:0] pick_high_reg;
  reg                   group_carry_reg;
  reg [     BEAT_W-1:0] beat_reg;
  reg                   out_valid_reg;
  reg [     BEAT_W-1:0] out_data_reg;

  function last_of_beat;
    input [GROUP_SUM_W-1:0] index;
    begin
      last_of_beat = (&index[BEAT_SLOT_W-1:0]) || (index == LAST_SUM[GROUP_SUM_W-1:0]);
    end
  endfunction

  // Sliced adds into the running total, which restarts with each sum. The
  // first value of a sum is taken after the adders, which keeps the restart
  // select off the carry chains. It leaves no carry, so its high slice is
  // the value's own.
  wire [SLICE_W-1:0] pick_low = group_pick_reg[SLICE_W-1:0];
  wire [SLICE_W:0] low_add = {1'b0, group_low_reg} + {1'b0, pick_low};
  wire group_low_carry = !s2_first_reg && low_add[SLICE_W];
  wire [SLICE_W-1:0] group_low_sum = s2_first_reg ? pick_low : low_add[SLICE_W-1:0];
  wire [SLICE_W-1:0] high_add = group_high_reg + pick_high_reg +
      {{(SLICE_W - 1) {1'b0}}, group_carry_reg};
  wire [SLICE_W-1:0] group_high_sum = s3_first_reg ? pick_high_reg : high_add;

  // A finished sum goes to its slot of the beat with its high slice, the low
  // slice coming from the running total's register
  wire sum_write = s3_valid_reg && s3_last_reg;
  wire [BEAT_SLOT_W-1:0] sum_slot = s3_sum_reg[BEAT_SLOT_W-1:0];
  wire beat_done = sum_write && last_of_beat(s3_sum_reg);
  wire beat_last = (s3_sum_reg[GROUP_SUM_W-1:BEAT_SLOT_W] == LAST_BEAT[BEAT_IDX_W-1:0]);

  // Issue. The last sum of a beat starts only with the output register free
  // or being taken, so that the beat it completes always finds it free.
  wire out_free = !out_valid_reg || gdata_ready;
  wire issue_stall = (next_pipe_reg == {PIPE_IDX_W{1'b0}}) && last_of_beat(
      next_sum_reg
  ) && !out_free;
  wire issue_now = issue_reg && !issue_stall;
  wire issue_last_pipe = (next_pipe_reg == LAST_PIPE[PIPE_IDX_W-1:0]);
  wire issue_done = issue_last_pipe && (next_sum_reg == LAST_SUM[GROUP_SUM_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || groups_abort) begin
      issue_reg       <= 1'b0;
      clear_mode_reg  <= 1'b0;
      next_sum_reg    <= {GROUP_SUM_W{1'b0}};
      next_pipe_reg   <= {PIPE_IDX_W{1'b0}};
      sel_reg         <= {GROUP_SUM_W{1'b0}};
      rd_clear_reg    <= {NUM_PIPES{1'b0}};
      s0_valid_reg    <= 1'b0;
      s1_valid_reg    <= 1'b0;
      s2_valid_reg    <= 1'b0;
      s3_valid_reg    <= 1'b0;
      group_carry_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (groups_start) begin
        issue_reg      <= 1'b1;
        clear_mode_reg <= groups_clear;
        next_sum_reg   <= {GROUP_SUM_W{1'b0}};
        next_pipe_reg  <= {PIPE_IDX_W{1'b0}};
      end else if (issue_now) begin
        next_pipe_reg <= issue_last_pipe ? {PIPE_IDX_W{1'b0}} : next_pipe_reg + 1'b1;
        next_sum_reg  <= issue_last_pipe ? next_sum_reg + 1'b1 : next_sum_reg;
        if (issue_done) begin
          issue_reg <= 1'b0;
        end
      end

      // Stage 0: the sum asked of every pipeline, cleared in one of them
      s0_valid_reg <= issue_now;
      rd_clear_reg <= {NUM_PIPES{1'b0}};
      if (issue_now) begin
        sel_reg <= next_sum_reg;
        rd_clear_reg[next_pipe_reg] <= clear_mode_reg;
        s0_pipe_reg <= next_pipe_reg;
        s0_first_reg <= (next_pipe_reg == {PIPE_IDX_W{1'b0}});
        s0_last_reg <= issue_last_pipe;
        s0_sum_reg <= next_sum_reg;
      end

      // Stage 1: the pipelines' values arrive, one is picked
      s1_valid_reg    <= s0_valid_reg;
      s1_pipe_reg     <= s0_pipe_reg;
      s1_first_reg    <= s0_first_reg;
      s1_last_reg     <= s0_last_reg;
      s1_sum_reg      <= s0_sum_reg;

      // Stage 2: low slice
      s2_valid_reg    <= s1_valid_reg;
      s2_first_reg    <= s1_first_reg;
      s2_last_reg     <= s1_last_reg;
      s2_sum_reg      <= s1_sum_reg;

      // Stage 3: high slice and carry
      s3_valid_reg    <= s2_valid_reg;
      s3_first_reg    <= s2_first_reg;
      s3_last_reg     <= s2_last_reg;
      s3_sum_reg      <= s2_sum_reg;
      group_carry_reg <= s2_valid_reg && group_low_carry;

      // Output beat, held until taken
      if (beat_done) begin
        out_valid_reg <= 1'b1;
      end else if (gdata_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  reg [BEAT_W-1:0] beat_next;
  integer slot;

  always @(*) begin
    beat_next = beat_reg;
    for (slot = 0; slot < SUMS_PER_BEAT; slot = slot + 1) begin
      if (sum_write && sum_slot == slot[BEAT_SLOT_W-1:0]) begin
        beat_next[slot*ENERGY_W+:ENERGY_W] = {group_high_sum, group_low_reg};
      end
    end
  end

  always @(posedge clk) begin
    group_pick_reg <= part_group[s1_pipe_reg*ENERGY_W+:ENERGY_W];
    pick_high_reg  <= group_pick_reg[ENERGY_W-1:SLICE_W];
    if (s2_valid_reg) begin
      group_low_reg <= group_low_sum;
    end
    if (s3_valid_reg) begin
      group_high_reg <= group_high_sum;
    end
    beat_reg <= beat_next;
    if (beat_done) begin
      out_data_reg <= beat_last ? beat_next & LAST_BEAT_MASK : beat_next;
    end
  end

  // An abort clears every group sum of every pipeline in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      group_clear_reg <= 1'b0;
    end else begin
      group_clear_reg <= groups_abort;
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

  assign trailer = {{(TRAILER_W - SUMS_W) {1'b0}}, totals};
  assign energy_total = totals[0+:ENERGY_W];
  assign reduce_busy = read_busy_reg || pick_valid_reg || flush_reg;
  assign part_clear = part_clear_reg;

  assign group_sel = sel_reg;
  assign group_rd_clear = rd_clear_reg;
  assign group_clear = group_clear_reg;
  assign groups_busy    = issue_reg || s0_valid_reg || s1_valid_reg || s2_valid_reg ||
      s3_valid_reg || out_valid_reg;
  assign gdata_valid = out_valid_reg;
  assign gdata_data = out_data_reg;

endmodule
