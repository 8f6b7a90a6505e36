// ============================================================================
// vmd_list_builder_pack_fv.sv : proof harness for the list packer
// ============================================================================

// The capacity task proves that no write job and no strobed byte reaches
// the list address plus twice the capacity, counted in bytes from the list
// address, with drains and resets in any cycle.
//
// The entries task counts words, not their values. The chunk queue is shown
// never to refuse a chunk under the walker's credits, a chunk is counted
// where it leaves the queue, and a list model cuts the passed candidates into
// lists of at most 256 entries, closes one at each i atom's last chunk, and
// stops at a failing exclusion row or at the first list past the capacity.
// In every cycle of a build the words of the model's lists equal the words
// sent under their strobes plus the words held in the list buffers, the copy
// register and the beat side, and at the outcome the words sent and the list
// and entry counts are the model's. The atom and class of each entry, its
// place in the beat and the header values are left to the unit tests, as is
// a build cut short by a drain.

`ifndef FV_BANKS
`define FV_BANKS 4
`endif

module vmd_list_builder_pack_fv (
    clk,
    rst_n,
    start,
    start_list_addr,
    start_capacity,
    start_excl,
    atom_count,
    drain,
    row_valid,
    row_data,
    row_err,
    in_valid,
    in_pass,
    in_tag,
    bwr_req_ready,
    bwr_data_ready,
    wr_idle,
    walk_err_valid,
    walk_err_cause
);

  parameter NUM_BANKS = `FV_BANKS;

  `include "vmd_defs.vh"

  localparam LANE_W = $clog2(NUM_BANKS);
  localparam COUNT_W = $clog2(NUM_BANKS + 1);
  localparam TALLY_W = 40;
  localparam PTR_W = $clog2(LB_OUT_BEATS) + 1;
  localparam CREDITS_W = $clog2(LB_CREDITS + 1);
  localparam LIST_CNT_W = 9;
  localparam WORD_IDX_W = $clog2(WORDS_PER_BEAT);

  // Packer states
  localparam [2:0] PACK_IDLE = 3'd0;
  localparam [2:0] PACK_RUN = 3'd1;
  localparam [2:0] PACK_LISTS = 3'd2;
  localparam [2:0] PACK_FLUSH = 3'd3;
  localparam [2:0] PACK_WAIT = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic [ADDR_W-1:0] start_list_addr;
  input logic [31:0] start_capacity;
  input logic start_excl;
  input logic [ATOM_CNT_W-1:0] atom_count;
  input logic drain;
  input logic row_valid;
  input logic [BEAT_W-1:0] row_data;
  input logic row_err;
  input logic in_valid;
  input logic [NUM_BANKS-1:0] in_pass;
  input logic [LB_TAG_W-1:0] in_tag;
  input logic bwr_req_ready;
  input logic bwr_data_ready;
  input logic wr_idle;
  input logic walk_err_valid;
  input logic [CAUSE_W-1:0] walk_err_cause;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                   row_ready;
  logic                   credit_return;
  logic                   bwr_req_valid;
  logic [     ADDR_W-1:0] bwr_req_addr;
  logic [JOB_BEATS_W-1:0] bwr_req_beats;
  logic                   bwr_data_valid;
  logic [     BEAT_W-1:0] bwr_data;
  logic [     STRB_W-1:0] bwr_strb;
  logic                   done;
  logic                   err_valid;
  logic [    CAUSE_W-1:0] err_cause;
  logic [           31:0] nlists;
  logic [           31:0] npairs;
  logic                   pack_idle;

  vmd_list_builder_pack #(
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_list_addr(start_list_addr),
      .start_capacity (start_capacity),
      .start_excl     (start_excl),
      .atom_count     (atom_count),
      .drain          (drain),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row_data       (row_data),
      .row_err        (row_err),
      .in_valid       (in_valid),
      .in_pass        (in_pass),
      .in_tag         (in_tag),
      .credit_return  (credit_return),
      .bwr_req_valid  (bwr_req_valid),
      .bwr_req_ready  (bwr_req_ready),
      .bwr_req_addr   (bwr_req_addr),
      .bwr_req_beats  (bwr_req_beats),
      .bwr_data_valid (bwr_data_valid),
      .bwr_data_ready (bwr_data_ready),
      .bwr_data       (bwr_data),
      .bwr_strb       (bwr_strb),
      .wr_idle        (wr_idle),
      .walk_err_valid (walk_err_valid),
      .walk_err_cause (walk_err_cause),
      .done           (done),
      .err_valid      (err_valid),
      .err_cause      (err_cause),
      .nlists         (nlists),
      .npairs         (npairs),
      .pack_idle      (pack_idle)
  );

  // ==========================================================================
  // Chunk decode
  // ==========================================================================

  logic                 in_first;
  logic                 in_last;
  logic                 in_end;
  logic [   ATOM_W-1:0] in_a_start;
  logic [ LB_LEN_W-1:0] in_a_len;
  logic [   ATOM_W-1:0] in_b_start;
  logic [ LB_LEN_W-1:0] in_b_len;
  logic [NUM_BANKS-1:0] lanes_a;
  logic [NUM_BANKS-1:0] lanes_b;

  assign in_first   = in_tag[LB_TAG_FIRST_BIT];
  assign in_last    = in_tag[LB_TAG_LAST_BIT];
  assign in_end     = in_tag[LB_TAG_END_BIT];
  assign in_a_start = in_tag[LB_TAG_A_START_LSB+:ATOM_W];
  assign in_a_len   = in_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W];
  assign in_b_start = in_tag[LB_TAG_B_START_LSB+:ATOM_W];
  assign in_b_len   = in_tag[LB_TAG_B_LEN_LSB+:LB_LEN_W];

  // Lanes of each range: atom a sits in lane a mod NUM_BANKS
  always_comb begin
    for (int l = 0; l < NUM_BANKS; l++) begin
      lanes_a[l] = int'(LANE_W'(l) - in_a_start[LANE_W-1:0]) < int'(in_a_len);
      lanes_b[l] = int'(LANE_W'(l) - in_b_start[LANE_W-1:0]) < int'(in_b_len);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic                 init_reg = 1'b1;
  logic                 run_reg;
  logic                 open_reg;
  logic                 excl_job_reg;
  logic                 in_atom_reg;
  logic                 ended_reg;
  logic                 walk_failed_reg;
  logic [CREDITS_W-1:0] credits_reg;
  logic [  TALLY_W-1:0] chunks_reg;
  logic [  TALLY_W-1:0] rows_reg;
  logic [  TALLY_W-1:0] firsts_reg;
  logic                 drained_reg;
  logic                 taken_reg;
  logic                 job_accept;
  logic                 beat_take;

  assign job_accept = bwr_req_valid && bwr_req_ready && !drain;
  assign beat_take  = bwr_data_valid && bwr_data_ready;

  always_ff @(posedge clk) begin
    init_reg <= 1'b0;
    run_reg  <= rst_n;
    if (!rst_n) begin
      open_reg        <= 1'b0;
      excl_job_reg    <= 1'b0;
      in_atom_reg     <= 1'b0;
      ended_reg       <= 1'b0;
      walk_failed_reg <= 1'b0;
      credits_reg     <= '0;
      chunks_reg      <= '0;
      rows_reg        <= '0;
      firsts_reg      <= '0;
      drained_reg     <= 1'b0;
      taken_reg       <= 1'b0;
    end else if (drain) begin
      open_reg    <= 1'b0;
      drained_reg <= 1'b1;
    end else if (start) begin
      open_reg        <= 1'b1;
      excl_job_reg    <= start_excl;
      in_atom_reg     <= 1'b0;
      ended_reg       <= 1'b0;
      walk_failed_reg <= 1'b0;
      credits_reg     <= '0;
      chunks_reg      <= '0;
      rows_reg        <= '0;
      firsts_reg      <= '0;
      drained_reg     <= 1'b0;
      taken_reg       <= 1'b1;
    end else begin
      if (done || err_valid) open_reg <= 1'b0;
      if (in_valid) begin
        chunks_reg <= chunks_reg + 1'b1;
        if (in_end) ended_reg <= 1'b1;
        if (in_first && !in_end) firsts_reg <= firsts_reg + 1'b1;
        if (in_first) in_atom_reg <= 1'b1;
        if (in_last) in_atom_reg <= 1'b0;
      end
      if (row_valid && row_ready) rows_reg <= rows_reg + 1'b1;
      if (walk_err_valid) walk_failed_reg <= 1'b1;
      credits_reg <= credits_reg + CREDITS_W'(in_valid) - CREDITS_W'(credit_return);
    end
  end

  always_comb begin
    if (init_reg) assume (!rst_n);

    // A build is taken only while the packer is idle, never with a drain
    if (start) assume (pack_idle && !drain && start_list_addr[BEAT_BYTES_LOG2-1:0] == '0);

    // The write path is idle only with every job's beats taken
    if (wr_idle) assume (!bwr_req_valid && u_dut.u_out.acc_ptr_reg == u_dut.u_out.sent_ptr_reg);

    // The walker issues a chunk only with a credit, in walk order
    if (in_valid) begin
      assume (open_reg && !ended_reg && !walk_failed_reg && int'(credits_reg) < LB_CREDITS);
      assume (in_atom_reg ? !in_first && !in_end : in_first || in_end);
      if (in_end) assume (!in_first && !in_last && in_a_len == '0 && in_b_len == '0);
      assume (int'(in_a_len) + int'(in_b_len) <= NUM_BANKS);
      assume ((lanes_a & lanes_b) == '0 && (in_pass & ~(lanes_a | lanes_b)) == '0);
      if (excl_job_reg && in_first && !in_end) assume (rows_reg > firsts_reg);
    end

    // Rows come only with exclusions, a cell-table failure before any chunk
    if (row_valid) assume (open_reg && excl_job_reg);
    if (walk_err_valid) begin
      assume (open_reg && chunks_reg == '0 && !walk_failed_reg && walk_err_cause != CAUSE_NONE);
    end
  end

  // ==========================================================================
  // Job and write tallies
  // ==========================================================================

  // Beats are counted from the build start: written (W), in accepted jobs
  // (A), read out of the buffer (R) and sent (S), with the full beats (FW)
  // and the one partial beat (PW) written. Words are counted as committed
  // into lists, taken by the beat side and sent under their strobes.
  logic [ ADDR_W-1:0] base_reg;
  logic [TALLY_W-1:0] cap_reg;
  logic [  PTR_W-1:0] ptr0_reg;
  logic [TALLY_W-1:0] beats_written_reg;
  logic [TALLY_W-1:0] beats_accepted_reg;
  logic [TALLY_W-1:0] beats_read_reg;
  logic [TALLY_W-1:0] beats_sent_reg;
  logic [TALLY_W-1:0] full_written_reg;
  logic [TALLY_W-1:0] words_committed_reg;
  logic [TALLY_W-1:0] words_taken_reg;
  logic [TALLY_W-1:0] words_sent_reg;
  logic [        6:0] strb_top;
  logic [        6:0] strb_bytes;

  always_comb begin
    strb_top   = '0;
    strb_bytes = '0;
    for (int b = 0; b < STRB_W; b++) begin
      if (bwr_strb[b]) strb_top = 7'(b + 1);
      strb_bytes = strb_bytes + 7'(bwr_strb[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_reg            <= '0;
      cap_reg             <= '0;
      ptr0_reg            <= '0;
      beats_written_reg   <= '0;
      beats_accepted_reg  <= '0;
      beats_read_reg      <= '0;
      beats_sent_reg      <= '0;
      full_written_reg    <= '0;
      words_committed_reg <= '0;
      words_taken_reg     <= '0;
      words_sent_reg      <= '0;
    end else if (start) begin
      base_reg            <= start_list_addr;
      cap_reg             <= TALLY_W'(start_capacity);
      ptr0_reg            <= u_dut.u_out.wr_ptr_reg;
      beats_written_reg   <= '0;
      beats_accepted_reg  <= '0;
      beats_read_reg      <= '0;
      beats_sent_reg      <= '0;
      full_written_reg    <= '0;
      words_committed_reg <= '0;
      words_taken_reg     <= '0;
      words_sent_reg      <= '0;
    end else begin
      if (drain) begin
        beats_written_reg <= beats_accepted_reg;
      end else if (u_dut.u_out.buf_write) begin
        beats_written_reg <= beats_written_reg + 1'b1;
      end
      if (u_dut.u_out.beat_full && !drain) full_written_reg <= full_written_reg + 1'b1;
      if (job_accept) beats_accepted_reg <= beats_accepted_reg + TALLY_W'(bwr_req_beats);
      if (u_dut.u_out.rd_en) beats_read_reg <= beats_read_reg + 1'b1;
      if (beat_take) begin
        beats_sent_reg <= beats_sent_reg + 1'b1;
        words_sent_reg <= words_sent_reg + TALLY_W'(strb_bytes[6:1]);
      end
      words_committed_reg <= words_committed_reg + TALLY_W'(u_dut.commit_words);
      if (u_dut.u_out.in_fire && !drain) begin
        words_taken_reg <= words_taken_reg + TALLY_W'(u_dut.u_out.in_count);
      end
    end
  end

  // ==========================================================================
  // State views
  // ==========================================================================

  logic                  partial;
  logic [   TALLY_W-1:0] partial_words;
  logic [   TALLY_W-1:0] out_fill;
  logic [    ADDR_W-1:0] job_rel;
  logic [   TALLY_W-1:0] job_limit;
  logic [   TALLY_W-1:0] strb_end;
  logic [   TALLY_W-1:0] room;
  logic [LIST_CNT_W-1:0] list_count    [2];
  logic [   TALLY_W-1:0] list_left     [2];
  logic [   TALLY_W-1:0] lists_held;
  logic [   TALLY_W-1:0] copy_held;
  logic [   TALLY_W-1:0] beats_held;
  logic [   TALLY_W-1:0] words_held;
  logic [   TALLY_W-1:0] sent_expected;
  logic [      BEAT_W:0] stage_slot    [2];
  logic                  stage_flag    [2];
  logic                  stage_flag_ok [2];
  logic                  copy_buf;
  logic                  fill_buf;
  logic [           1:0] closed;
  logic [   TALLY_W-1:0] copied;
  logic [   TALLY_W-1:0] stage_count;

  assign list_count[0] = u_dut.list_count_reg[0];
  assign list_count[1] = u_dut.list_count_reg[1];
  assign stage_slot[0] = u_dut.u_out.u_stage.slot_reg[0];
  assign stage_slot[1] = u_dut.u_out.u_stage.slot_reg[1];
  assign copy_buf      = u_dut.copy_buf_reg;
  assign fill_buf      = u_dut.fill_buf_reg;
  assign closed        = u_dut.closed_reg;
  assign partial       = u_dut.u_out.partial_valid_reg;
  assign partial_words = TALLY_W'(u_dut.u_out.partial_words_reg);
  assign out_fill      = TALLY_W'(u_dut.u_out.fill_reg);
  assign room          = TALLY_W'({u_dut.room_hi_reg, u_dut.room_lo_reg});
  assign job_rel       = bwr_req_addr - base_reg;
  assign job_limit     = (cap_reg + WORDS_PER_BEAT - 1) >> WORD_IDX_W;
  assign strb_end      = (beats_sent_reg << BEAT_BYTES_LOG2) + TALLY_W'(strb_top);
  assign copied        = TALLY_W'(u_dut.copy_row_reg) * NUM_BANKS;
  assign stage_count   = TALLY_W'(u_dut.u_out.stage_count);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      list_left[b]  = TALLY_W'(list_count[b]) + 2 - ((copy_buf == 1'(b)) ? copied : '0);
      stage_flag[b] = stage_slot[b][BEAT_W];
    end

    // Entry j of the stage holds beat S + j, and only the partial beat is
    // flagged
    for (int j = 0; j < 2; j++) begin
      stage_flag_ok[j] = TALLY_W'(j) >= stage_count ||
          stage_flag[u_dut.u_out.u_stage.head_reg+1'(j)] ==
          (partial && beats_sent_reg + TALLY_W'(j) == full_written_reg);
    end

    lists_held = (closed[0] ? list_left[0] : '0) + (closed[1] ? list_left[1] : '0);
    copy_held  = u_dut.copy_valid_reg ? TALLY_W'(u_dut.copy_count_reg) : '0;

    // Words between the beat side's input and the write port
    if (partial && beats_sent_reg <= full_written_reg) begin
      beats_held = ((beats_written_reg - beats_sent_reg - 1) << WORD_IDX_W) + partial_words;
    end else begin
      beats_held = (beats_written_reg - beats_sent_reg) << WORD_IDX_W;
    end
    words_held = lists_held + copy_held + out_fill + beats_held;

    if (partial && beats_sent_reg > full_written_reg) begin
      sent_expected = ((beats_sent_reg - 1) << WORD_IDX_W) + partial_words;
    end else begin
      sent_expected = beats_sent_reg << WORD_IDX_W;
    end
  end

  // ==========================================================================
  // Induction hints
  // ==========================================================================

  h_state_legal :
  assert property (@(posedge clk) !rst_n || u_dut.state_reg <= PACK_WAIT);

  // Nothing moves before the first build
  h_untaken :
  assert property (@(posedge clk) !rst_n || taken_reg ||
                   (u_dut.state_reg == PACK_IDLE && !u_dut.u_out.running_reg &&
                    !u_dut.u_out.req_valid_reg && beats_written_reg == '0 &&
                    full_written_reg == '0 && !partial && words_committed_reg == '0));

  // Beat pointers follow the tallies
  h_ptr_written :
  assert property (@(posedge clk) !rst_n ||
                   u_dut.u_out.wr_ptr_reg == ptr0_reg + PTR_W'(beats_written_reg));
  h_ptr_accepted :
  assert property (@(posedge clk) !rst_n ||
                   u_dut.u_out.acc_ptr_reg == ptr0_reg + PTR_W'(beats_accepted_reg));
  h_ptr_read :
  assert property (@(posedge clk) !rst_n ||
                   u_dut.u_out.rd_ptr_reg == ptr0_reg + PTR_W'(beats_read_reg));
  h_ptr_sent :
  assert property (@(posedge clk) !rst_n ||
                   u_dut.u_out.sent_ptr_reg == ptr0_reg + PTR_W'(beats_sent_reg));
  h_beat_order :
  assert property (@(posedge clk) !rst_n ||
                   (beats_sent_reg <= beats_read_reg && beats_read_reg <= beats_accepted_reg &&
                    beats_accepted_reg <= beats_written_reg &&
                    beats_written_reg - beats_read_reg <= LB_OUT_BEATS &&
                    beats_written_reg <= full_written_reg + TALLY_W'(partial) &&
                    full_written_reg <= beats_read_reg + LB_OUT_BEATS));
  h_stage_fill :
  assert property (@(posedge clk) !rst_n ||
                   (beats_read_reg - beats_sent_reg ==
                    stage_count + TALLY_W'(u_dut.u_out.rd_pending_reg) &&
                    stage_count + TALLY_W'(u_dut.u_out.rd_pending_reg) <= 2));
  h_stage_fifo :
  assert property (@(posedge clk) !rst_n ||
                   (u_dut.u_out.u_stage.out_valid_reg == (stage_count != '0) &&
                    (run_reg ? u_dut.u_out.u_stage.in_ready_reg == (stage_count != 2) :
                     !u_dut.u_out.u_stage.in_ready_reg && stage_count == '0 &&
                     !u_dut.u_out.rd_pending_reg) &&
                    u_dut.u_out.u_stage.tail_reg ==
                    u_dut.u_out.u_stage.head_reg + 1'(stage_count)));
  h_stage_flags :
  assert property (@(posedge clk) !rst_n || (stage_flag_ok[0] && stage_flag_ok[1]));
  h_read_flag :
  assert property (@(posedge clk) !rst_n || !u_dut.u_out.rd_pending_reg ||
                   u_dut.u_out.rd_partial_reg ==
                   (partial && beats_read_reg - 1 == full_written_reg));
  h_partial :
  assert property (@(posedge clk) !rst_n || !partial ||
                   (u_dut.u_out.partial_ptr_reg == ptr0_reg + PTR_W'(full_written_reg) &&
                    partial_words != '0 && (full_written_reg << WORD_IDX_W) + partial_words <= cap_reg));
  h_full_room :
  assert property (@(posedge clk) !rst_n || full_written_reg <= (cap_reg >> WORD_IDX_W));

  // Jobs cover written beats from the list address
  h_job_beats :
  assert property (@(posedge clk) !rst_n || !u_dut.u_out.req_valid_reg ||
                   (u_dut.u_out.req_beats_reg != '0 && !u_dut.u_out.carry_reg &&
                    beats_accepted_reg + TALLY_W'(u_dut.u_out.req_beats_reg) <= beats_written_reg));
  h_job_addr :
  assert property (@(posedge clk) !rst_n || drained_reg || !taken_reg ||
                   {u_dut.u_out.addr_hi_reg, u_dut.u_out.addr_lo_reg} +
                   {31'd0, u_dut.u_out.carry_reg, 32'd0} ==
                   base_reg + ADDR_W'(beats_accepted_reg << BEAT_BYTES_LOG2));
  h_job_drained :
  assert property (@(posedge clk) !rst_n || !drained_reg ||
                   (!u_dut.u_out.req_valid_reg && !u_dut.u_out.running_reg));

  // List buffers close in order and the copy walks the oldest one
  h_buffers :
  assert property (@(posedge clk) !rst_n ||
                   ((closed[!copy_buf] ? closed[copy_buf] : 1'b1) &&
                    u_dut.fill_count_reg < LB_LIST_MAX &&
                    (!u_dut.running ||
                     (fill_buf == (copy_buf ^ (closed == 2'b01 || closed == 2'b10)) &&
                      (!closed[fill_buf] || u_dut.fill_count_reg == '0)))));
  h_list_counts :
  assert property (@(posedge clk) !rst_n ||
                   ((!closed[0] || (list_count[0] != '0 && list_count[0] <= LB_LIST_MAX)) &&
                    (!closed[1] || (list_count[1] != '0 && list_count[1] <= LB_LIST_MAX))));
  h_copy_row :
  assert property (@(posedge clk) !rst_n ||
                   (closed[copy_buf] ? copied < TALLY_W'(list_count[copy_buf]) + 2 :
                    u_dut.copy_row_reg == '0));
  h_lists_done :
  assert property (@(posedge clk) !rst_n || u_dut.running || u_dut.state_reg == PACK_LISTS ||
                   (closed == 2'b00 && !u_dut.copy_valid_reg));
  h_copy_count :
  assert property (@(posedge clk) !rst_n || !u_dut.copy_valid_reg ||
                   (u_dut.copy_count_reg != '0 && int'(u_dut.copy_count_reg) <= NUM_BANKS));

  // Capacity left and words in flight
  h_room :
  assert property (@(posedge clk) !rst_n ||
                   (room + words_committed_reg == cap_reg && words_committed_reg <= cap_reg &&
                    u_dut.room_hi_zero_reg == (u_dut.room_hi_reg == '0)));
  h_words_held :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   words_committed_reg == words_taken_reg + lists_held + copy_held);
  h_words_beats :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   (words_taken_reg == (full_written_reg << WORD_IDX_W) + out_fill +
                    (partial ? partial_words : '0) &&
                    beats_written_reg == full_written_reg + TALLY_W'(partial) &&
                    (!partial || (out_fill == '0 && u_dut.u_out.flush_done_reg))));
  h_words_sent :
  assert property (@(posedge clk) !rst_n || words_sent_reg == sent_expected);
  h_flush :
  assert property (@(posedge clk) !rst_n || drained_reg || !u_dut.u_out.flush_done_reg ||
                   (out_fill == '0 && u_dut.state_reg != PACK_RUN && u_dut.state_reg != PACK_LISTS));
  h_out_stopped :
  assert property (@(posedge clk) !rst_n ||
                   (u_dut.state_reg != PACK_IDLE && u_dut.state_reg != PACK_WAIT) ||
                   !u_dut.u_out.running_reg);
  h_out_empty :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   (u_dut.state_reg != PACK_IDLE && u_dut.state_reg != PACK_WAIT) ||
                   beats_sent_reg == beats_written_reg);
  h_out_running :
  assert property (@(posedge clk) !rst_n || drained_reg || u_dut.u_out.running_reg ||
                   (closed == 2'b00 && !u_dut.copy_valid_reg && out_fill == '0 &&
                    u_dut.state_reg != PACK_RUN && u_dut.state_reg != PACK_LISTS &&
                    u_dut.state_reg != PACK_FLUSH));

`ifdef FV_CAPACITY
  // ==========================================================================
  // Capacity
  // ==========================================================================

  // Jobs follow each other from the list address and stop at the beat that
  // holds the last word of the capacity
  a_job_capacity :
  assert property (@(posedge clk) !rst_n || !bwr_req_valid ||
                   (job_rel == ADDR_W'(beats_accepted_reg << BEAT_BYTES_LOG2) &&
                    TALLY_W'(job_rel >> BEAT_BYTES_LOG2) + TALLY_W'(bwr_req_beats) <= job_limit));

  // Beat S of the stream is written at byte 64 S of the list
  a_strb_capacity :
  assert property (@(posedge clk) !rst_n || !beat_take || bwr_strb == '0 ||
                   strb_end <= (cap_reg << 1));
`endif

`ifdef FV_ENTRIES
  // ==========================================================================
  // Passed candidates through the stages
  // ==========================================================================

  // Each chunk is counted where it leaves the queue, in candidate order:
  // slot p is candidate p of range a and then range b, and candidate atom a
  // is passed when lane a mod NUM_BANKS is.
  logic [           COUNT_W-1:0] head_count;
  logic                          head_stop;
  logic [NUM_BANKS+LB_TAG_W-1:0] head;
  logic [          LB_TAG_W-1:0] head_tag;
  logic [         NUM_BANKS-1:0] head_pass;
  logic [            ATOM_W-1:0] slot_atom;
  logic [           CLASS_W-1:0] word_class;
  logic [            ATOM_W-1:0] word_partner;
  logic                          row_bad;
  logic [            BEAT_W-1:0] head_row;

  assign head      = u_dut.in_q_head;
  assign head_tag  = head[LB_TAG_W-1:0];
  assign head_pass = head[NUM_BANKS+LB_TAG_W-1:LB_TAG_W];
  assign head_row  = u_dut.row_q_head[BEAT_W-1:0];

  always_comb begin
    head_count = '0;
    if (!head_tag[LB_TAG_END_BIT]) begin
      for (int p = 0; p < NUM_BANKS; p++) begin
        if (p < int'(head_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W])) begin
          slot_atom = head_tag[LB_TAG_A_START_LSB+:ATOM_W] + ATOM_W'(p);
        end else begin
          slot_atom = head_tag[LB_TAG_B_START_LSB+:ATOM_W] + ATOM_W'(p) -
              ATOM_W'(head_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W]);
        end
        if (p < int'(head_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W]) +
                int'(head_tag[LB_TAG_B_LEN_LSB+:LB_LEN_W]) &&
            head_pass[slot_atom[LANE_W-1:0]]) begin
          head_count = head_count + 1'b1;
        end
      end
    end

    // A row fails on a read error, a header-class word or a partner past
    // the loaded atoms
    row_bad = u_dut.row_q_head[BEAT_W];
    for (int w = 0; w < EXCL_WORDS; w++) begin
      word_class   = head_row[w*LIST_WORD_W+LW_CLASS_LSB+:CLASS_W];
      word_partner = head_row[w*LIST_WORD_W+:ATOM_W];
      if (word_class == CLASS_HEADER) row_bad = 1'b1;
      if (word_class != CLASS_NORMAL && {1'b0, word_partner} >= u_dut.atom_count_reg) begin
        row_bad = 1'b1;
      end
    end
    head_stop = u_dut.excl_reg && head_tag[LB_TAG_FIRST_BIT] && !head_tag[LB_TAG_END_BIT] &&
        row_bad;
  end

  // Shadow of the four stages: count, last, end and row failure
  logic [3:0][COUNT_W-1:0] shadow_count;
  logic [3:0]              shadow_last;
  logic [3:0]              shadow_end;
  logic [3:0]              shadow_stop;

  always_ff @(posedge clk) begin
    if (u_dut.advance && u_dut.pop) begin
      shadow_count[0] <= head_count;
      shadow_last[0]  <= head_tag[LB_TAG_LAST_BIT];
      shadow_end[0]   <= head_tag[LB_TAG_END_BIT];
      shadow_stop[0]  <= head_stop;
    end
    if (u_dut.advance) begin
      for (int s = 1; s < 4; s++) begin
        shadow_count[s] <= shadow_count[s-1];
        shadow_last[s]  <= shadow_last[s-1];
        shadow_end[s]   <= shadow_end[s-1];
        shadow_stop[s]  <= shadow_stop[s-1];
      end
    end
  end

  // The walker's credits keep the chunk queue from filling, so no chunk is
  // dropped ahead of the head
  h_queue_fifo :
  assert property (@(posedge clk) !rst_n ||
                   (u_dut.u_in_q.out_valid_reg == (u_dut.u_in_q.count_reg != '0) &&
                    int'(u_dut.u_in_q.count_reg) <= LB_CREDITS &&
                    (run_reg ? u_dut.u_in_q.in_ready_reg ==
                     (int'(u_dut.u_in_q.count_reg) != LB_CREDITS) :
                     !u_dut.u_in_q.in_ready_reg && u_dut.u_in_q.count_reg == '0)));
  h_queue_credits :
  assert property (@(posedge clk) !rst_n || !open_reg ||
                   (!drained_reg && u_dut.u_in_q.count_reg <= credits_reg));
  a_queue_room :
  assert property (@(posedge clk) !rst_n || !u_dut.in_push || u_dut.in_q_ready);

  // ==========================================================================
  // List model
  // ==========================================================================

  // Lists of the passed candidates, cut at 256 entries and at the i atom's
  // last chunk. A list fails when the words before it, its two header words
  // and its entries pass the capacity.
  logic               model_open_reg;
  logic [TALLY_W-1:0] model_fill_reg;
  logic [TALLY_W-1:0] model_words_reg;
  logic [TALLY_W-1:0] model_lists_reg;
  logic [TALLY_W-1:0] model_pairs_reg;
  logic               model_open_next;
  logic [TALLY_W-1:0] model_fill_next;
  logic [TALLY_W-1:0] model_words_next;
  logic [TALLY_W-1:0] model_lists_next;
  logic [TALLY_W-1:0] model_pairs_next;
  logic [TALLY_W-1:0] model_total;
  logic [TALLY_W-1:0] model_rest;

  always_comb begin
    model_open_next  = model_open_reg;
    model_fill_next  = model_fill_reg;
    model_words_next = model_words_reg;
    model_lists_next = model_lists_reg;
    model_pairs_next = model_pairs_reg;
    model_total      = model_fill_reg + TALLY_W'(shadow_count[3]);
    model_rest       = model_total - LB_LIST_MAX;
    if (walk_err_valid && u_dut.running) begin
      model_open_next = 1'b0;
    end else if (u_dut.s4_take && model_open_reg) begin
      if (shadow_end[3] || shadow_stop[3]) begin
        model_open_next = 1'b0;
      end else if (model_total >= LB_LIST_MAX) begin
        if (model_words_reg + LB_LIST_WORDS > cap_reg) begin
          model_open_next = 1'b0;
        end else begin
          model_words_next = model_words_reg + LB_LIST_WORDS;
          model_lists_next = model_lists_reg + 1;
          model_pairs_next = model_pairs_reg + LB_LIST_MAX;
          model_fill_next  = shadow_last[3] ? '0 : model_rest;
          if (shadow_last[3] && model_rest != '0) begin
            if (model_words_next + 2 + model_rest > cap_reg) begin
              model_open_next = 1'b0;
            end else begin
              model_words_next = model_words_next + 2 + model_rest;
              model_lists_next = model_lists_next + 1;
              model_pairs_next = model_pairs_next + model_rest;
            end
          end
        end
      end else if (shadow_last[3] && model_total != '0) begin
        if (model_words_reg + 2 + model_total > cap_reg) begin
          model_open_next = 1'b0;
        end else begin
          model_words_next = model_words_reg + 2 + model_total;
          model_lists_next = model_lists_reg + 1;
          model_pairs_next = model_pairs_reg + model_total;
          model_fill_next  = '0;
        end
      end else begin
        model_fill_next = shadow_last[3] ? '0 : model_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_open_reg  <= 1'b0;
      model_fill_reg  <= '0;
      model_words_reg <= '0;
      model_lists_reg <= '0;
      model_pairs_reg <= '0;
    end else if (start) begin
      model_open_reg  <= 1'b1;
      model_fill_reg  <= '0;
      model_words_reg <= '0;
      model_lists_reg <= '0;
      model_pairs_reg <= '0;
    end else if (!drain && !drained_reg) begin
      model_open_reg  <= model_open_next;
      model_fill_reg  <= model_fill_next;
      model_words_reg <= model_words_next;
      model_lists_reg <= model_lists_next;
      model_pairs_reg <= model_pairs_next;
    end
  end

  // ==========================================================================
  // Stage hints
  // ==========================================================================

  logic [COUNT_W-1:0] s1_count;
  logic [COUNT_W-1:0] s2_count;
  logic [COUNT_W-1:0] s3_count;

  always_comb begin
    s1_count = '0;
    s2_count = '0;
    s3_count = '0;
    for (int p = 0; p < NUM_BANKS; p++) begin
      s1_count = s1_count + COUNT_W'(u_dut.s1_slot_pass[p]);
      s2_count = s2_count + COUNT_W'(u_dut.s2_pass_reg[p]);
      s3_count = s3_count + COUNT_W'(u_dut.s3_pass_reg[p]);
    end
  end

  h_stage1 :
  assert property (@(posedge clk) !rst_n || !u_dut.s1_valid_reg ||
                   (s1_count == shadow_count[0] &&
                    shadow_last[0] == u_dut.s1_tag_reg[LB_TAG_LAST_BIT] &&
                    shadow_end[0] == u_dut.s1_tag_reg[LB_TAG_END_BIT] &&
                    shadow_stop[0] == (u_dut.excl_reg && u_dut.s1_tag_reg[LB_TAG_FIRST_BIT] &&
                                       !u_dut.s1_end && u_dut.s1_row_cause != CAUSE_NONE)));
  h_stage2 :
  assert property (@(posedge clk) !rst_n || !u_dut.s2_valid_reg ||
                   (s2_count == shadow_count[1] &&
                    shadow_last[1] == u_dut.s2_tag_reg[LB_TAG_LAST_BIT] &&
                    shadow_end[1] == u_dut.s2_tag_reg[LB_TAG_END_BIT] &&
                    shadow_stop[1] == (u_dut.s2_cause_reg != CAUSE_NONE)));
  h_stage3 :
  assert property (@(posedge clk) !rst_n || !u_dut.s3_valid_reg ||
                   (s3_count == shadow_count[2] && u_dut.s3_npass_reg == shadow_count[2] &&
                    shadow_last[2] == u_dut.s3_tag_reg[LB_TAG_LAST_BIT] &&
                    shadow_end[2] == u_dut.s3_tag_reg[LB_TAG_END_BIT] &&
                    shadow_stop[2] == (u_dut.s3_cause_reg != CAUSE_NONE)));
  h_stage4 :
  assert property (@(posedge clk) !rst_n || !u_dut.s4_valid_reg ||
                   (u_dut.s4_npass_reg == shadow_count[3] &&
                    shadow_last[3] == u_dut.s4_last && shadow_end[3] == u_dut.s4_end &&
                    shadow_stop[3] == u_dut.s4_stop_row));
  // The model runs with the packer and holds its open list
  h_model_state :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   (model_open_reg == u_dut.running &&
                    (!model_open_reg || model_fill_reg == TALLY_W'(u_dut.fill_count_reg))));
  h_model_words :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   (model_words_reg == words_committed_reg &&
                    model_words_reg == (model_lists_reg << 1) + model_pairs_reg &&
                    model_lists_reg == TALLY_W'(u_dut.nlists_reg) &&
                    model_pairs_reg == TALLY_W'(npairs)));

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Every word of a committed list is held or sent, once
  a_entries_held :
  assert property (@(posedge clk) !rst_n || drained_reg ||
                   model_words_reg == words_sent_reg + words_held);

  // At the outcome the words sent and the counts are the model's lists
  a_entries_written :
  assert property (@(posedge clk) !rst_n || drained_reg || !(done || err_valid) ||
                   (words_sent_reg == model_words_reg && TALLY_W'(npairs) == model_pairs_reg &&
                    TALLY_W'(nlists) == model_lists_reg));
`endif

endmodule
