// ============================================================================
// vmd_list_builder_filter_chk.sv : filter chunk timing and i position
// ============================================================================

module vmd_list_builder_filter_chk #(
    parameter NUM_BANKS = 8,
    parameter SETUP_LAT = 5
) (
    clk,
    rst_n,
    start,
    in_valid,
    in_lane_valid,
    in_ipos_load,
    in_ipos_bank,
    in_i_first,
    in_tag,
    bank_pos,
    chunk_pos_i,
    out_valid,
    out_pass,
    out_tag
);

  `include "vmd_defs.vh"

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int LANE_POS_W = 3 * POS_W;

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic in_valid;
  input logic [NUM_BANKS-1:0] in_lane_valid;
  input logic in_ipos_load;
  input logic [BANK_IDX_W-1:0] in_ipos_bank;
  input logic in_i_first;
  input logic [LB_TAG_W-1:0] in_tag;
  input logic [NUM_BANKS*LANE_POS_W-1:0] bank_pos;
  input logic [LANE_POS_W-1:0] chunk_pos_i;
  input logic out_valid;
  input logic [NUM_BANKS-1:0] out_pass;
  input logic [LB_TAG_W-1:0] out_tag;

  // ==========================================================================
  // Chunk history
  // ==========================================================================
  logic                 valid_q   [FILT_LAT];
  logic [NUM_BANKS-1:0] lane_q    [FILT_LAT];
  logic [ LB_TAG_W-1:0] tag_q     [FILT_LAT];
  logic                 in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < FILT_LAT; k++) begin
        valid_q[k] <= 1'b0;
        lane_q[k]  <= '0;
      end
    end else begin
      valid_q[0] <= in_valid;
      lane_q[0]  <= in_valid ? in_lane_valid : '0;
      for (int k = 1; k < FILT_LAT; k++) begin
        valid_q[k] <= valid_q[k-1];
        lane_q[k]  <= lane_q[k-1];
      end
    end
    tag_q[0] <= in_tag;
    for (int k = 1; k < FILT_LAT; k++) tag_q[k] <= tag_q[k-1];
  end

  always_comb begin
    in_flight = 1'b0;
    for (int k = 0; k < FILT_LAT; k++) in_flight = in_flight || valid_q[k];
  end

  // ==========================================================================
  // i position of each chunk
  // ==========================================================================
  // A load waits for exactly one first chunk. Both are cleared by reset and by
  // start, because a drained walk may leave a load behind.
  logic                  next_loaded;
  logic                  current_known;
  logic [LANE_POS_W-1:0] next_pos;
  logic [LANE_POS_W-1:0] current_pos;
  logic [LANE_POS_W-1:0] load_pos;
  logic [LANE_POS_W-1:0] expect_pos_i;

  assign load_pos     = bank_pos[in_ipos_bank*LANE_POS_W+:LANE_POS_W];
  assign expect_pos_i = in_i_first ? next_pos : current_pos;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      next_loaded   <= 1'b0;
      current_known <= 1'b0;
    end else if (in_valid) begin
      if (in_ipos_load) next_loaded <= 1'b1;
      else if (in_i_first) next_loaded <= 1'b0;
      if (in_i_first) current_known <= 1'b1;
    end
    if (in_valid && in_ipos_load) next_pos <= load_pos;
    if (in_valid && in_i_first) current_pos <= next_pos;
  end

  // Setup cycles left after start
  int setup_left;
  always @(posedge clk) begin
    if (!rst_n) setup_left <= 0;
    else if (start) setup_left <= SETUP_LAT - 1;
    else if (setup_left > 0) setup_left <= setup_left - 1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_in_known :
  assert property (!$isunknown({start, in_valid}));
  a_chunk_known :
  assert property (in_valid |-> !$isunknown({in_lane_valid, in_ipos_load, in_i_first, in_tag}));
  a_ipos_bank_known :
  assert property (in_valid && in_ipos_load |-> !$isunknown(in_ipos_bank) && !$isunknown(load_pos));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane_known
    a_pos_known :
    assert property (in_valid && in_lane_valid[b] |-> !$isunknown(
        bank_pos[b*LANE_POS_W+:LANE_POS_W]
    ));
  end

  // The i record takes a bank that carries no candidate in its chunk.
  a_ipos_bank_free :
  assert property (in_valid && in_ipos_load |-> !in_lane_valid[in_ipos_bank]);

  // A first chunk follows a load, and a load is used before the next one.
  a_first_loaded :
  assert property (in_valid && in_i_first |-> next_loaded);
  a_load_once :
  assert property (in_valid && in_ipos_load && !in_i_first |-> !next_loaded);

  // A candidate chunk belongs to an i atom.
  a_chunk_has_i :
  assert property (in_valid && |in_lane_valid |-> current_known || in_i_first);

  // Start meets an empty filter, and no chunk enters until the setup is done.
  a_start_empty :
  assert property (start |-> !in_valid && !in_flight);
  a_setup_gap :
  assert property (setup_left > 0 |-> !in_valid);

  // ==========================================================================
  // i position and results
  // ==========================================================================
  a_pos_i :
  assert property (in_valid && (in_i_first || current_known) |-> chunk_pos_i == expect_pos_i);

  a_out_valid :
  assert property (out_valid == valid_q[FILT_LAT-1]);
  a_out_tag :
  assert property (out_valid |-> out_tag == tag_q[FILT_LAT-1]);
  a_out_pass_lanes :
  assert property ((out_pass & ~lane_q[FILT_LAT-1]) == '0);
  a_out_known :
  assert property (!$isunknown({out_valid, out_pass}));

  a_reset_clear :
  assert property (disable iff (1'b0) !rst_n |=> !out_valid && out_pass == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic load_prev;
  always @(posedge clk) begin
    if (!rst_n) load_prev <= 1'b0;
    else load_prev <= in_valid && in_ipos_load;
  end

  c_first_after_load :
  cover property (in_valid && in_i_first && load_prev);
  c_load_with_first :
  cover property (in_valid && in_i_first && in_ipos_load);
  c_chunk_after_setup :
  cover property (in_valid && $past(start, SETUP_LAT));
  c_all_pass :
  cover property (out_valid && out_pass == '1);
  c_some_pass :
  cover property (out_valid && out_pass != '0 && out_pass != lane_q[FILT_LAT-1]);

endmodule
