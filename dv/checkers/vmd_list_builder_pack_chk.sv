// ============================================================================
// vmd_list_builder_pack_chk.sv : assertions for the list packer
// ============================================================================

module vmd_list_builder_pack_chk #(
    parameter NUM_BANKS = 8
) (
    clk,
    rst_n,
    start,
    start_list_addr,
    start_capacity,
    drain,
    row_valid,
    row_ready,
    in_valid,
    in_pass,
    in_tag,
    credit_return,
    bwr_req_valid,
    bwr_req_ready,
    bwr_req_addr,
    bwr_req_beats,
    bwr_data_valid,
    bwr_data_ready,
    bwr_data,
    bwr_strb,
    wr_idle,
    done,
    err_valid,
    err_cause,
    nlists,
    npairs,
    pack_idle,
    in_push,
    in_q_ready,
    in_q_count,
    in_q_valid,
    need_row,
    row_q_valid,
    fill_count,
    closed,
    fill_buf,
    s4_lists,
    s4_has_entries,
    s4_spill
);

  `include "vmd_defs.vh"

  localparam IN_CNT_W = $clog2(LB_CREDITS + 1);

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic [ADDR_W-1:0] start_list_addr;
  input logic [31:0] start_capacity;
  input logic drain;
  input logic row_valid;
  input logic row_ready;
  input logic in_valid;
  input logic [NUM_BANKS-1:0] in_pass;
  input logic [LB_TAG_W-1:0] in_tag;
  input logic credit_return;
  input logic bwr_req_valid;
  input logic bwr_req_ready;
  input logic [ADDR_W-1:0] bwr_req_addr;
  input logic [JOB_BEATS_W-1:0] bwr_req_beats;
  input logic bwr_data_valid;
  input logic bwr_data_ready;
  input logic [BEAT_W-1:0] bwr_data;
  input logic [STRB_W-1:0] bwr_strb;
  input logic wr_idle;
  input logic done;
  input logic err_valid;
  input logic [CAUSE_W-1:0] err_cause;
  input logic [31:0] nlists;
  input logic [31:0] npairs;
  input logic pack_idle;
  input logic in_push;
  input logic in_q_ready;
  input logic [IN_CNT_W-1:0] in_q_count;
  input logic in_q_valid;
  input logic need_row;
  input logic row_q_valid;
  input logic [8:0] fill_count;
  input logic [1:0] closed;
  input logic fill_buf;
  input logic s4_lists;
  input logic s4_has_entries;
  input logic s4_spill;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  logic job_accept;
  logic beat_take;
  logic [ADDR_W+JOB_BEATS_W-1:0] req_job;
  logic strb_contiguous;
  logic strb_partial;
  int strb_bytes;
  int credits_out;
  int beats_owed;
  longint beats_accepted;
  longint beats_sent;
  longint list_base;
  longint list_end;
  longint list_beats;
  longint words_sent;
  longint lanes_passed;
  logic partial_sent;
  logic active;
  logic counts_held;
  logic [31:0] nlists_last;
  logic [31:0] npairs_last;

  assign job_accept = bwr_req_valid && bwr_req_ready && !drain;
  assign beat_take  = bwr_data_valid && bwr_data_ready;
  assign req_job    = {bwr_req_addr, bwr_req_beats};

  // Strobes cover whole words from byte 0
  always_comb begin
    strb_bytes = 0;
    for (int b = 0; b < STRB_W; b++) strb_bytes += int'(bwr_strb[b]);
    strb_contiguous = (bwr_strb == STRB_W'((65'd1 << strb_bytes) - 1)) && (strb_bytes % 2 == 0);
    strb_partial    = (strb_bytes != STRB_W);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_out    <= 0;
      beats_owed     <= 0;
      beats_accepted <= 0;
      beats_sent     <= 0;
      list_base      <= 0;
      list_end       <= 0;
      list_beats     <= 0;
      words_sent     <= 0;
      lanes_passed   <= 0;
      partial_sent   <= 1'b0;
      active         <= 1'b0;
      counts_held    <= 1'b0;
    end else begin
      counts_held <= !start;
      nlists_last <= nlists;
      npairs_last <= npairs;
      if (start) begin
        list_base      <= longint'(start_list_addr);
        list_end       <= longint'(start_list_addr) + 2 * longint'(start_capacity);
        list_beats     <= (2 * longint'(start_capacity) + BEAT_W / 8 - 1) >> BEAT_BYTES_LOG2;
        beats_accepted <= 0;
        beats_sent     <= 0;
        words_sent     <= 0;
        lanes_passed   <= 0;
        partial_sent   <= 1'b0;
        active         <= 1'b1;
      end else begin
        if (job_accept) beats_accepted <= beats_accepted + longint'(bwr_req_beats);
        if (beat_take && !drain) beats_sent <= beats_sent + 1;
        if (beat_take && !drain) words_sent <= words_sent + strb_bytes / 2;
        if (in_push && !in_tag[LB_TAG_END_BIT]) lanes_passed <= lanes_passed + $countones(in_pass);
        if (beat_take && strb_partial) partial_sent <= 1'b1;
      end
      if (done || err_valid || drain) active <= 1'b0;
      if (start || drain) begin
        credits_out <= 0;
      end else begin
        credits_out <= credits_out + int'(in_valid && active) - int'(credit_return);
      end
      beats_owed <= beats_owed + (job_accept ? int'(bwr_req_beats) : 0) - int'(beat_take);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset and job control
  // ==========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !row_ready && !credit_return && !bwr_req_valid && !bwr_data_valid && !done && !err_valid);
  a_flags_known :
  assert property (!$isunknown(
      {row_ready, credit_return, bwr_req_valid, bwr_data_valid, done, err_valid, pack_idle}
  ));

  a_start_idle :
  assert property (start |-> pack_idle);
  a_idle_quiet :
  assert property (pack_idle |-> !bwr_req_valid && !bwr_data_valid && beats_owed == 0);

  // ==========================================================================
  // Chunk queue and rows
  // ==========================================================================

  // The walker's credits keep the queue from filling
  a_credits :
  assert property (credits_out >= 0 && credits_out <= LB_CREDITS);
  a_queue_room :
  assert property (in_push |-> in_q_ready);
  a_queue_count :
  assert property (disable iff (!rst_n || drain || start) int'(in_q_count) <= credits_out);

  // The walker passes an i atom's row before its first chunk
  a_row_first :
  assert property (in_q_valid && need_row |-> row_q_valid);

  // ==========================================================================
  // List buffers
  // ==========================================================================

  a_fill_count :
  assert property (fill_count < LB_LIST_MAX);
  a_fill_open :
  assert property (s4_lists && s4_has_entries |-> !closed[fill_buf]);
  a_spill_open :
  assert property (s4_lists && s4_spill |-> closed == 2'b00);

  // ==========================================================================
  // Write jobs and data
  // ==========================================================================

  a_req_hold :
  assert property (bwr_req_valid && !bwr_req_ready |=> bwr_req_valid || drain);
  a_req_stable :
  assert property (bwr_req_valid && !bwr_req_ready ##1 bwr_req_valid |-> $stable(req_job));
  a_req_shape :
  assert property (bwr_req_valid |->
      bwr_req_beats >= 1 && bwr_req_beats <= LB_OUT_BEATS &&
      bwr_req_addr[BEAT_BYTES_LOG2-1:0] == 0);

  // Jobs follow each other from the list address
  a_req_addr :
  assert property (bwr_req_valid && !drain |->
      longint'(bwr_req_addr) == list_base + BEAT_W / 8 * beats_accepted);

  // No job passes the beat that holds the last word of the capacity
  a_req_capacity :
  assert property (bwr_req_valid && !drain |->
      beats_accepted + longint'(bwr_req_beats) <= list_beats);

  a_data_hold :
  assert property (bwr_data_valid && !bwr_data_ready |=> bwr_data_valid);
  a_data_stable :
  assert property (bwr_data_valid && !bwr_data_ready |=> $stable({bwr_data, bwr_strb}));
  a_data_owed :
  assert property (bwr_data_valid |-> beats_owed > 0);
  // The buffer and the two beats read ahead of the port
  a_owed_range :
  assert property (beats_owed >= 0 && beats_owed <= LB_OUT_BEATS + 2);

  // Only the last beat of a build is partial, and no strobe reaches the end
  // of the capacity.
  a_strb_shape :
  assert property (bwr_data_valid |-> strb_contiguous && strb_bytes != 0);
  a_strb_last :
  assert property (disable iff (!rst_n || drain) beat_take |-> !partial_sent);
  a_strb_capacity :
  assert property (disable iff (!rst_n || drain) beat_take |->
      list_base + BEAT_W / 8 * beats_sent + strb_bytes <= list_end);

  // ==========================================================================
  // Outcome
  // ==========================================================================

  a_done_pulse :
  assert property (done |=> !done);
  a_err_pulse :
  assert property (err_valid |=> !err_valid);
  a_done_err_apart :
  assert property (!(done && err_valid));
  a_outcome_written :
  assert property (done || err_valid |-> beats_owed == 0 && !bwr_req_valid && $past(wr_idle));
  a_outcome_all_sent :
  assert property (done || err_valid |-> beats_sent == beats_accepted);
  a_err_cause :
  assert property (err_valid |-> err_cause != CAUSE_NONE);
  a_counts_rise :
  assert property (counts_held |-> nlists >= nlists_last && npairs >= npairs_last);

  // Every word of the written lists goes out once, and a completed build
  // lists every passed candidate
  a_words_written :
  assert property (done || err_valid |-> words_sent == 2 * longint'(nlists) + longint'(npairs));
  a_pairs_passed :
  assert property (done |-> longint'(npairs) == lanes_passed);
  a_counts_order :
  assert property (npairs >= nlists && longint'(npairs) <= LB_LIST_MAX * longint'(nlists));

endmodule
