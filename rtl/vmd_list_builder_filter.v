// ============================================================================
// vmd_list_builder_filter.v : list builder filter lanes and box setup
// ============================================================================

module vmd_list_builder_filter (
    clk,
    rst_n,
    start,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    list_cutoff2,
    in_valid,
    in_lane_valid,
    in_ipos_load,
    in_ipos_bank,
    in_i_first,
    in_tag,
    bank_pos,
    out_valid,
    out_pass,
    out_tag
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam TERMS = 6;
  localparam LZ_W = 6;
  localparam NORM_SHIFT_W = 5;
  localparam EXP_W = 7;
  localparam LANE_POS_W = 3 * POS_W;

  // Cycles from start until every setup register holds its final value. A
  // chunk may enter from the cycle SETUP_LAT after start, which the bound
  // checker asserts.
  /* verilator lint_off UNUSEDPARAM */
  localparam SETUP_LAT = 5;
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Build start and the registers sampled there
  input wire start;
  input wire [POS_W-1:0] box_x;
  input wire [POS_W-1:0] box_y;
  input wire [POS_W-1:0] box_z;
  input wire [POS_W-1:0] box_bx;
  input wire [POS_W-1:0] box_cx;
  input wire [POS_W-1:0] box_cy;
  input wire [R2_W-1:0] list_cutoff2;

  // Chunks from the walker, aligned with the bank outputs
  input wire in_valid;
  input wire [NUM_BANKS-1:0] in_lane_valid;
  input wire in_ipos_load;
  input wire [BANK_IDX_W-1:0] in_ipos_bank;
  input wire in_i_first;
  input wire [LB_TAG_W-1:0] in_tag;
  input wire [NUM_BANKS*LANE_POS_W-1:0] bank_pos;

  // Results to the packer
  output wire out_valid;
  output wire [NUM_BANKS-1:0] out_pass;
  output wire [LB_TAG_W-1:0] out_tag;

  // Leading zeros of a 32-bit word, 32 for zero
  function [LZ_W-1:0] leading_zeros(input [POS_W-1:0] value);
    integer bit_index;
    reg     found;
    begin
      leading_zeros = POS_W[LZ_W-1:0];
      found         = 1'b0;
      for (bit_index = POS_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = POS_W[LZ_W-1:0] - 1'b1 - bit_index[LZ_W-1:0];
          found         = 1'b1;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Setup: register samples
  // ==========================================================================
  // The setup stages run freely from the samples, so every stage settles
  // within SETUP_LAT cycles of start and then holds until the next one.
  reg [TERMS*POS_W-1:0] box_sample_reg;
  reg [       R2_W-1:0] cutoff_sample_reg;

  always @(posedge clk) begin
    if (rst_n && start) begin
      box_sample_reg    <= {box_cy, box_cx, box_bx, box_z, box_y, box_x};
      cutoff_sample_reg <= list_cutoff2;
    end
  end

  // ==========================================================================
  // Setup: magnitudes
  // ==========================================================================
  // The off-diagonal registers are signed, and -2^31 has the magnitude 2^31.
  wire [TERMS*POS_W-1:0] box_mag;
  wire [      TERMS-1:0] box_neg;

  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_mag
      wire [POS_W-1:0] value = box_sample_reg[t*POS_W+:POS_W];
      wire value_neg = (t >= 3) && value[POS_W-1];
      reg [POS_W-1:0] mag_reg;
      reg neg_reg;
      always @(posedge clk) begin
        mag_reg <= value_neg ? -value : value;
        neg_reg <= value_neg;
      end
      assign box_mag[t*POS_W+:POS_W] = mag_reg;
      assign box_neg[t]              = neg_reg;
    end
  endgenerate

  // ==========================================================================
  // Setup: shared shift and leading zeros of the cutoff
  // ==========================================================================
  reg     [POS_W-1:0] box_union;
  integer             u;
  always @(*) begin
    box_union = {POS_W{1'b0}};
    for (u = 0; u < TERMS; u = u + 1) begin
      box_union = box_union | box_mag[u*POS_W+:POS_W];
    end
  end

  // A union below 2 takes the shift 31, as for the value 1.
  wire [LZ_W-1:0] union_lz = leading_zeros(box_union);
  reg  [NORM_SHIFT_W-1:0] shift_reg;
  reg  [   LZ_W-1:0] cutoff_lz_reg;
  always @(posedge clk) begin
    shift_reg     <= union_lz[LZ_W-1] ? {NORM_SHIFT_W{1'b1}} : union_lz[NORM_SHIFT_W-1:0];
    cutoff_lz_reg <= leading_zeros(cutoff_sample_reg);
  end

  // ==========================================================================
  // Setup: normalized box values
  // ==========================================================================
  wire [TERMS*FILT_W-1:0] norm;
  wire [       TERMS-1:0] norm_neg;

  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_norm
      /* verilator lint_off UNUSEDSIGNAL */
      wire [POS_W-1:0] scaled = box_mag[t*POS_W+:POS_W] << shift_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [FILT_W-1:0] norm_reg;
      reg norm_neg_reg;
      always @(posedge clk) begin
        norm_reg     <= scaled[POS_W-1-:FILT_W];
        norm_neg_reg <= box_neg[t];
      end
      assign norm[t*FILT_W+:FILT_W] = norm_reg;
      assign norm_neg[t]            = norm_neg_reg;
    end
  endgenerate

  // ==========================================================================
  // Setup: threshold
  // ==========================================================================
  // The exponent 2 sh - 8 runs from -8 to 54. Upward the cutoff saturates once
  // its leading one would pass bit 31. Downward, for sh below 4, it is rounded
  // up by adding 2^(8 - 2 sh) - 1 ahead of the shift.
  wire [EXP_W-1:0] exponent = {1'b0, shift_reg, 1'b0} - FILT_CUT_BIAS[EXP_W-1:0];
  wire exponent_neg = exponent[EXP_W-1];
  wire up_saturate = (cutoff_sample_reg != {R2_W{1'b0}}) && ({1'b0, cutoff_lz_reg} < exponent);
  wire [FILT_CUT_BIAS-1:0] round_mask = {FILT_CUT_BIAS{1'b1}} >> {shift_reg[1:0], 1'b0};
  wire [R2_W:0] round_add = {{(R2_W + 1 - FILT_CUT_BIAS) {1'b0}}, round_mask};
  wire [R2_W-1:0] up_value = up_saturate ? {R2_W{1'b1}} : cutoff_sample_reg << exponent[LZ_W-1:0];

  reg exponent_neg_reg;
  reg [3:0] down_shift_reg;
  reg [R2_W-1:0] up_reg;
  reg [R2_W:0] round_reg;
  always @(posedge clk) begin
    exponent_neg_reg <= exponent_neg;
    down_shift_reg   <= FILT_CUT_BIAS[3:0] - {1'b0, shift_reg[1:0], 1'b0};
    up_reg           <= up_value;
    round_reg        <= {1'b0, cutoff_sample_reg} + round_add;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  R2_W:0] down_value = round_reg >> down_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [R2_W-1:0] threshold_reg;
  always @(posedge clk) begin
    threshold_reg <= exponent_neg_reg ? down_value[R2_W-1:0] : up_reg;
  end

  // ==========================================================================
  // i position
  // ==========================================================================
  // A load takes the bank output of its lane for the next i atom. The first
  // chunk of that atom switches to it, and the loading chunk keeps the old one.
  // Neither register takes a chunk during reset, although they have no reset.
  // The lane position is selected by in_i_first alone, which keeps the valid
  // gating off the path into the subtractors. An idle cycle is masked later.
  reg  [LANE_POS_W-1:0] next_i_reg;
  reg  [LANE_POS_W-1:0] current_i_reg;
  wire                  take_next = rst_n && in_valid && in_i_first;
  wire [LANE_POS_W-1:0] chunk_pos_i = in_i_first ? next_i_reg : current_i_reg;

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ipos_load) begin
      next_i_reg <= bank_pos[in_ipos_bank*LANE_POS_W+:LANE_POS_W];
    end
    if (take_next) begin
      current_i_reg <= next_i_reg;
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [NUM_BANKS-1:0] lane_pass;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_lane
      vmd_list_builder_lane u_lane (
          .clk      (clk),
          .pos_i    (chunk_pos_i),
          .pos_j    (bank_pos[b*LANE_POS_W+:LANE_POS_W]),
          .norm     (norm),
          .norm_neg (norm_neg),
          .threshold(threshold_reg),
          .pass     (lane_pass[b])
      );
    end
  endgenerate

  // ==========================================================================
  // Valid, lane mask and tag alongside the lanes
  // ==========================================================================
  reg                     valid_reg     [0:FILT_LAT-1];
  reg     [NUM_BANKS-1:0] lane_valid_reg[0:FILT_LAT-1];
  reg     [ LB_TAG_W-1:0] tag_reg       [0:FILT_LAT-1];

  integer                 k;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < FILT_LAT; k = k + 1) begin
        valid_reg[k]      <= 1'b0;
        lane_valid_reg[k] <= {NUM_BANKS{1'b0}};
      end
    end else begin
      valid_reg[0]      <= in_valid;
      lane_valid_reg[0] <= in_valid ? in_lane_valid : {NUM_BANKS{1'b0}};
      for (k = 1; k < FILT_LAT; k = k + 1) begin
        valid_reg[k]      <= valid_reg[k-1];
        lane_valid_reg[k] <= lane_valid_reg[k-1];
      end
    end
  end

  integer m;
  always @(posedge clk) begin
    tag_reg[0] <= in_tag;
    for (m = 1; m < FILT_LAT; m = m + 1) begin
      tag_reg[m] <= tag_reg[m-1];
    end
  end

  assign out_valid = valid_reg[FILT_LAT-1];
  assign out_pass  = lane_valid_reg[FILT_LAT-1] & lane_pass;
  assign out_tag   = tag_reg[FILT_LAT-1];

endmodule
