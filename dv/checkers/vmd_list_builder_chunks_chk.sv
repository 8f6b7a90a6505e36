// ============================================================================
// vmd_list_builder_chunks_chk.sv : assertions for the builder's chunk issue
// ============================================================================

module vmd_list_builder_chunks_chk (
    clk,
    rst_n,
    drain,
    begin_job,
    bld_rd_valid,
    ck_valid,
    ck_lane_valid,
    ck_ipos_load,
    ck_ipos_bank,
    ck_i_first,
    ck_tag,
    credit_return,
    credit_count,
    issue_stage,
    row_take,
    row_credit,
    item_push,
    item_ready,
    ride,
    issue_ipos,
    row_wait,
    b_take,
    range_ready,
    range_release
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam logic [NUM_BANKS-1:0] BANK_ONE = 1;

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic begin_job;
  input logic [NUM_BANKS-1:0] bld_rd_valid;
  input logic ck_valid;
  input logic [NUM_BANKS-1:0] ck_lane_valid;
  input logic ck_ipos_load;
  input logic [BANK_IDX_W-1:0] ck_ipos_bank;
  input logic ck_i_first;
  input logic [LB_TAG_W-1:0] ck_tag;
  input logic credit_return;
  input logic [5:0] credit_count;
  input logic issue_stage;
  input logic row_take;
  input logic [15:0] row_credit;
  input logic item_push;
  input logic item_ready;
  input logic ride;
  input logic issue_ipos;
  input logic row_wait;
  input logic b_take;
  input logic [1:0] range_ready;
  input logic [1:0] range_release;

  // ==========================================================================
  // Shadow counts
  // ==========================================================================

  logic ck_end;
  logic ck_first;
  logic ck_last;
  int   ck_a_len;
  int   ck_b_len;
  int   outstanding;

  assign ck_end   = ck_tag[LB_TAG_END_BIT];
  assign ck_first = ck_tag[LB_TAG_FIRST_BIT];
  assign ck_last  = ck_tag[LB_TAG_LAST_BIT];
  assign ck_a_len = int'(ck_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W]);
  assign ck_b_len = int'(ck_tag[LB_TAG_B_LEN_LSB+:LB_LEN_W]);

  // Chunks at the port less credits returned, counted from the ports
  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(ck_valid) - int'(credit_return);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reads and chunks
  // ==========================================================================

  // Every read is followed by its chunk, and a chunk reads only its own banks.
  a_read_chunk :
  assert property (bld_rd_valid != 0 |=> ck_valid || drain);
  a_chunk_reads :
  assert property (ck_valid |-> $past(
      bld_rd_valid
  ) == (ck_lane_valid | (ck_ipos_load ? (BANK_ONE << ck_ipos_bank) : '0)));
  a_ipos_bank_free :
  assert property (ck_valid && ck_ipos_load |-> !ck_lane_valid[ck_ipos_bank]);
  a_lane_count :
  assert property (ck_valid |-> $countones(ck_lane_valid) == ck_a_len + ck_b_len);
  a_chunk_size :
  assert property (ck_valid |-> ck_a_len + ck_b_len <= NUM_BANKS);
  a_b_after_a :
  assert property (ck_valid && ck_b_len != 0 |-> ck_a_len != 0);
  a_first_tag :
  assert property (ck_valid |-> ck_i_first == ck_first);
  a_end_alone :
  assert property (ck_valid && ck_end |-> !ck_first && !ck_last && ck_lane_valid == 0 && !ck_ipos_load);
  a_chunk_carries :
  assert property (ck_valid |-> ck_end || ck_first || ck_last || ck_lane_valid != 0 || ck_ipos_load);

  // ==========================================================================
  // Credits and rows
  // ==========================================================================

  a_credits :
  assert property (outstanding <= LB_CREDITS);
  a_credit_returned :
  assert property (credit_return |-> outstanding > 0);

  // A credit is taken at issue, two cycles ahead of the chunk at the port.
  a_credit_count :
  assert property (disable iff (!rst_n || drain)
      int'(credit_count) + outstanding + int'(ck_valid) + int'(issue_stage) == LB_CREDITS);

  a_row_credit_room :
  assert property (row_take |-> row_credit != 16'hFFFF);

  // ==========================================================================
  // Items and tables
  // ==========================================================================

  a_item_room :
  assert property (item_push |-> item_ready);
  a_release_ready :
  assert property ((range_release & ~range_ready) == 0);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_ride :
  cover property (ride);
  c_ipos_alone :
  cover property (issue_ipos);
  c_row_wait :
  cover property (row_wait && ck_valid);
  c_credits_out :
  cover property (credit_count == 0);
  c_full_chunk :
  cover property (ck_valid && ck_a_len == NUM_BANKS);
  c_next_range :
  cover property (b_take);
  c_next_range_last :
  cover property (ck_valid && ck_b_len != 0 && ck_last);
  c_empty_atom :
  cover property (ck_valid && ck_first && ck_last && ck_lane_valid == 0);
  c_both_tables :
  cover property (range_ready == 2'b11);

endmodule
