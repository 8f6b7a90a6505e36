// ============================================================================
// vmd_list_builder_pack.v : list builder packer and list buffers
// ============================================================================

module vmd_list_builder_pack (
    clk,
    rst_n,
    start,
    start_list_addr,
    start_capacity,
    start_excl,
    atom_count,
    drain,
    row_valid,
    row_ready,
    row_data,
    row_err,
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
    walk_err_valid,
    walk_err_cause,
    done,
    err_valid,
    err_cause,
    nlists,
    npairs,
    pack_idle
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam LANE_W = $clog2(NUM_BANKS);
  localparam COUNT_W = $clog2(NUM_BANKS + 1);
  localparam IN_W = NUM_BANKS + LB_TAG_W;
  localparam IN_CNT_W = $clog2(LB_CREDITS + 1);
  localparam ROW_Q_W = BEAT_W + 1;
  localparam LIST_CNT_W = 9;
  localparam LIST_ROWS = LB_LIST_MAX / NUM_BANKS;
  localparam LIST_ROW_W = $clog2(LIST_ROWS);
  localparam COPY_ROWS = (LB_LIST_WORDS + NUM_BANKS - 1) / NUM_BANKS;
  localparam COPY_ROW_W = $clog2(COPY_ROWS);
  localparam HEAD_WORDS = LB_LIST_WORDS - LB_LIST_MAX;
  localparam SEQ_W = LB_LEN_W + 1;
  localparam CAP_W = 32;
  localparam LOW_W = LIST_CNT_W + 1;
  localparam HIGH_W = CAP_W - LOW_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_LISTS = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Job, sampled at start
  input wire start;
  input wire [ADDR_W-1:0] start_list_addr;
  input wire [CAP_W-1:0] start_capacity;
  input wire start_excl;
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire drain;

  // Exclusion rows in walk order
  input wire row_valid;
  output wire row_ready;
  input wire [BEAT_W-1:0] row_data;
  input wire row_err;

  // Chunk results from the filter
  input wire in_valid;
  input wire [NUM_BANKS-1:0] in_pass;
  input wire [LB_TAG_W-1:0] in_tag;
  output wire credit_return;

  // Write client
  output wire bwr_req_valid;
  input wire bwr_req_ready;
  output wire [ADDR_W-1:0] bwr_req_addr;
  output wire [JOB_BEATS_W-1:0] bwr_req_beats;
  output wire bwr_data_valid;
  input wire bwr_data_ready;
  output wire [BEAT_W-1:0] bwr_data;
  output wire [STRB_W-1:0] bwr_strb;
  input wire wr_idle;

  // Outcome
  input wire walk_err_valid;
  input wire [CAUSE_W-1:0] walk_err_cause;
  output wire done;
  output wire err_valid;
  output wire [CAUSE_W-1:0] err_cause;
  output wire [31:0] nlists;
  output wire [31:0] npairs;
  output wire pack_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Control
  reg  [                      2:0] state_reg;
  reg                              excl_reg;
  reg  [           ATOM_CNT_W-1:0] atom_count_reg;
  reg  [                LOW_W-1:0] room_lo_reg;
  reg  [               HIGH_W-1:0] room_hi_reg;
  reg                              room_hi_zero_reg;
  reg  [              CAUSE_W-1:0] cause_reg;
  reg                              done_reg;
  reg                              err_valid_reg;
  reg  [                     31:0] nlists_reg;
  reg  [                LOW_W-1:0] pairs_lo_reg;
  reg  [               HIGH_W-1:0] pairs_hi_reg;
  wire                             running = (state_reg == ST_RUN);
  wire                             clear = drain || start;
  wire                             advance;

  // Input queues
  wire                             in_push;
  // Queue ready and counts, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             in_q_ready;
  wire [             IN_CNT_W-1:0] in_q_count;
  wire [                      1:0] row_q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             in_q_valid;
  wire [                 IN_W-1:0] in_q_head;
  wire                             row_q_ready;
  wire                             row_q_valid;
  wire [              ROW_Q_W-1:0] row_q_head;
  wire                             need_row;
  wire                             pop;

  // Stage 1: chunk and its exclusion row
  reg                              s1_valid_reg;
  reg  [             LB_TAG_W-1:0] s1_tag_reg;
  reg  [            NUM_BANKS-1:0] s1_pass_reg;
  reg  [               BEAT_W-1:0] s1_row_reg;
  reg                              s1_row_err_reg;
  reg  [     NUM_BANKS*ATOM_W-1:0] s1_atom;
  reg  [            NUM_BANKS-1:0] s1_slot_pass;
  wire [              CAUSE_W-1:0] s1_row_cause;

  // Stage 2: slots in candidate order
  reg                              s2_valid_reg;
  reg  [             LB_TAG_W-1:0] s2_tag_reg;
  reg  [              CAUSE_W-1:0] s2_cause_reg;
  reg  [     NUM_BANKS*ATOM_W-1:0] s2_atom_reg;
  reg  [            NUM_BANKS-1:0] s2_pass_reg;
  wire [    NUM_BANKS*CLASS_W-1:0] s2_class;

  // Stage 3: entries with their compaction shift
  reg                              s3_valid_reg;
  reg  [             LB_TAG_W-1:0] s3_tag_reg;
  reg  [              CAUSE_W-1:0] s3_cause_reg;
  reg  [NUM_BANKS*LIST_WORD_W-1:0] s3_entry_reg;
  reg  [            NUM_BANKS-1:0] s3_pass_reg;
  reg  [     NUM_BANKS*LANE_W-1:0] s3_shift_reg;
  reg  [              COUNT_W-1:0] s3_npass_reg;

  // Stage 4: compacted entries
  reg                              s4_valid_reg;
  reg  [             LB_TAG_W-1:0] s4_tag_reg;
  reg  [              CAUSE_W-1:0] s4_cause_reg;
  reg  [NUM_BANKS*LIST_WORD_W-1:0] s4_entry_reg;
  reg  [              COUNT_W-1:0] s4_npass_reg;

  // List buffers
  reg                              fill_buf_reg;
  reg  [           LIST_CNT_W-1:0] fill_count_reg;
  reg  [                      1:0] closed_reg;
  reg  [               ATOM_W-1:0] list_atom_reg                   [0:1];
  reg  [           LIST_CNT_W-1:0] list_count_reg                  [0:1];

  // Copy to the beat side
  reg                              copy_buf_reg;
  reg  [           COPY_ROW_W-1:0] copy_row_reg;
  reg                              copy_valid_reg;
  reg  [              COUNT_W-1:0] copy_count_reg;
  reg  [NUM_BANKS*LIST_WORD_W-1:0] copy_words_reg;
  wire                             out_ready;
  wire                             out_flushed;
  wire                             out_idle;

  // ==========================================================================
  // Input queues
  // ==========================================================================

  // The walker holds one credit per entry, so the chunk queue never fills.
  assign in_push = in_valid && (state_reg != ST_IDLE) && !drain;

  vmd_fifo #(
      .WIDTH(IN_W),
      .DEPTH(LB_CREDITS),
      .CNT_W(IN_CNT_W)
  ) u_in_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_push),
      .in_ready (in_q_ready),
      .in_data  ({in_pass, in_tag}),
      .out_valid(in_q_valid),
      .out_ready(pop),
      .out_data (in_q_head),
      .count    (in_q_count)
  );

  vmd_fifo #(
      .WIDTH(ROW_Q_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_row_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (row_valid && running && !drain),
      .in_ready (row_q_ready),
      .in_data  ({row_err, row_data}),
      .out_valid(row_q_valid),
      .out_ready(pop && need_row),
      .out_data (row_q_head),
      .count    (row_q_count)
  );

  assign row_ready = row_q_ready && running && !drain;

  // The first chunk of an i atom takes its row
  assign need_row = excl_reg && in_q_head[LB_TAG_FIRST_BIT] && !in_q_head[LB_TAG_END_BIT];
  assign pop = advance && in_q_valid && (!need_row || row_q_valid);
  assign credit_return = pop;

  // ==========================================================================
  // Stage 1: slots in candidate order
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    if (advance && pop) begin
      s1_tag_reg  <= in_q_head[LB_TAG_W-1:0];
      s1_pass_reg <= in_q_head[IN_W-1:LB_TAG_W];
    end
    if (advance && pop && need_row) begin
      s1_row_reg     <= row_q_head[BEAT_W-1:0];
      s1_row_err_reg <= row_q_head[BEAT_W];
    end
  end

  // Slot p holds candidate p of the chunk, range a ahead of range b. Candidate
  // atom a arrives in lane a mod NUM_BANKS.
  wire [ATOM_W-1:0] a_start = s1_tag_reg[LB_TAG_A_START_LSB+:ATOM_W];
  wire [LB_LEN_W-1:0] a_len = s1_tag_reg[LB_TAG_A_LEN_LSB+:LB_LEN_W];
  wire [ATOM_W-1:0] b_start = s1_tag_reg[LB_TAG_B_START_LSB+:ATOM_W];
  wire [LB_LEN_W-1:0] b_len = s1_tag_reg[LB_TAG_B_LEN_LSB+:LB_LEN_W];
  wire [ATOM_W-1:0] b_base = b_start - {{(ATOM_W - LB_LEN_W) {1'b0}}, a_len};
  wire [SEQ_W-1:0] seq_len = {1'b0, a_len} + {1'b0, b_len};
  wire s1_end = s1_tag_reg[LB_TAG_END_BIT];
  reg [ATOM_W-1:0] slot_atom;
  integer p;

  always @(*) begin
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      slot_atom = (p < a_len) ? a_start + p[ATOM_W-1:0] : b_base + p[ATOM_W-1:0];
      s1_atom[p*ATOM_W+:ATOM_W] = slot_atom;
      s1_slot_pass[p] = !s1_end && (p < seq_len) && s1_pass_reg[slot_atom[LANE_W-1:0]];
    end
  end

  vmd_list_builder_excl #(
      .NUM_BANKS(NUM_BANKS)
  ) u_excl (
      .clk       (clk),
      .advance   (advance),
      .excl      (excl_reg),
      .atom_count(atom_count_reg),
      .row_data  (s1_row_reg),
      .row_err   (s1_row_err_reg),
      .slot_atom (s1_atom),
      .row_cause (s1_row_cause),
      .slot_class(s2_class)
  );

  // ==========================================================================
  // Stage 2: classes and compaction shifts
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid_reg <= 1'b0;
    end else if (advance) begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s2_tag_reg <= s1_tag_reg;
      s2_atom_reg <= s1_atom;
      s2_pass_reg <= s1_slot_pass;
      s2_cause_reg <= (excl_reg && s1_tag_reg[LB_TAG_FIRST_BIT] && !s1_end) ?
          s1_row_cause : CAUSE_NONE;
    end
  end

  // Inclusive count of failed slots from slot 0, by doubling spans. A passed
  // slot moves down by its count.
  reg [NUM_BANKS*COUNT_W-1:0] gaps;
  reg [NUM_BANKS*COUNT_W-1:0] gaps_next;
  reg [NUM_BANKS*LIST_WORD_W-1:0] s2_entry;
  reg [NUM_BANKS*LANE_W-1:0] s2_shift;
  integer span;

  always @(*) begin
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      gaps[p*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, !s2_pass_reg[p]};
    end
    for (span = 1; span < NUM_BANKS; span = span * 2) begin
      gaps_next = gaps;
      for (p = span; p < NUM_BANKS; p = p + 1) begin
        gaps_next[p*COUNT_W+:COUNT_W] = gaps[p*COUNT_W+:COUNT_W] + gaps[(p-span)*COUNT_W+:COUNT_W];
      end
      gaps = gaps_next;
    end
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      s2_shift[p*LANE_W+:LANE_W] = gaps[p*COUNT_W+:LANE_W];
      s2_entry[p*LIST_WORD_W+:LIST_WORD_W] = {
        s2_class[p*CLASS_W+:CLASS_W], s2_atom_reg[p*ATOM_W+:ATOM_W]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid_reg <= 1'b0;
    end else if (advance) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s3_tag_reg   <= s2_tag_reg;
      s3_cause_reg <= s2_cause_reg;
      s3_entry_reg <= s2_entry;
      s3_pass_reg  <= s2_pass_reg;
      s3_shift_reg <= s2_shift;
      s3_npass_reg <= NUM_BANKS[COUNT_W-1:0] - gaps[(NUM_BANKS-1)*COUNT_W+:COUNT_W];
    end
  end

  // ==========================================================================
  // Stage 3: compaction
  // ==========================================================================

  // Each level moves a slot down by one bit of its shift, low bit first.
  // Order is kept and no two slots meet, because the shifts never fall along
  // the candidate order.
  reg [NUM_BANKS*LIST_WORD_W-1:0] pack_entry;
  reg [NUM_BANKS*LIST_WORD_W-1:0] pack_entry_next;
  reg [NUM_BANKS-1:0] pack_live;
  reg [NUM_BANKS-1:0] pack_live_next;
  reg [NUM_BANKS*LANE_W-1:0] pack_shift;
  reg [NUM_BANKS*LANE_W-1:0] pack_shift_next;
  integer level;

  always @(*) begin
    pack_entry = s3_entry_reg;
    pack_live  = s3_pass_reg;
    pack_shift = s3_shift_reg;
    for (level = 0; level < LANE_W; level = level + 1) begin
      pack_entry_next = {(NUM_BANKS * LIST_WORD_W) {1'b0}};
      pack_live_next  = {NUM_BANKS{1'b0}};
      pack_shift_next = {(NUM_BANKS * LANE_W) {1'b0}};
      for (p = 0; p < NUM_BANKS; p = p + 1) begin
        if (p + (1 << level) < NUM_BANKS && pack_live[p+(1<<level)] &&
            pack_shift[(p+(1<<level))*LANE_W+level]) begin
          pack_live_next[p] = 1'b1;
          pack_entry_next[p*LIST_WORD_W+:LIST_WORD_W] =
              pack_entry[(p+(1<<level))*LIST_WORD_W+:LIST_WORD_W];
          pack_shift_next[p*LANE_W+:LANE_W] = pack_shift[(p+(1<<level))*LANE_W+:LANE_W];
        end else if (pack_live[p] && !pack_shift[p*LANE_W+level]) begin
          pack_live_next[p] = 1'b1;
          pack_entry_next[p*LIST_WORD_W+:LIST_WORD_W] = pack_entry[p*LIST_WORD_W+:LIST_WORD_W];
          pack_shift_next[p*LANE_W+:LANE_W] = pack_shift[p*LANE_W+:LANE_W];
        end
      end
      pack_entry = pack_entry_next;
      pack_live  = pack_live_next;
      pack_shift = pack_shift_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s4_valid_reg <= 1'b0;
    end else if (advance) begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s4_tag_reg   <= s3_tag_reg;
      s4_cause_reg <= s3_cause_reg;
      s4_entry_reg <= pack_entry;
      s4_npass_reg <= s3_npass_reg;
    end
  end

  // ==========================================================================
  // Stage 4: lists
  // ==========================================================================

  wire s4_last = s4_tag_reg[LB_TAG_LAST_BIT];
  wire s4_end = s4_tag_reg[LB_TAG_END_BIT];
  wire [ATOM_W-1:0] s4_atom = s4_tag_reg[LB_TAG_I_LSB+:ATOM_W];
  wire s4_stop_row = (s4_cause_reg != CAUSE_NONE);
  wire [LIST_CNT_W-1:0] npass_wide = {{(LIST_CNT_W - COUNT_W) {1'b0}}, s4_npass_reg};
  wire [LIST_CNT_W-1:0] total = fill_count_reg + npass_wide;
  wire [LIST_CNT_W-1:0] room = LB_LIST_MAX[LIST_CNT_W-1:0] - fill_count_reg;
  wire reach_max = (total >= LB_LIST_MAX[LIST_CNT_W-1:0]);
  wire spill = (total > LB_LIST_MAX[LIST_CNT_W-1:0]);
  wire fill_free = !closed_reg[fill_buf_reg];
  wire other_free = !closed_reg[!fill_buf_reg];
  wire has_entries = (s4_npass_reg != 0);

  // A chunk waits for the buffers it writes
  wire s4_ready = s4_end || s4_stop_row || !has_entries || (fill_free && (!spill || other_free));
  wire s4_take = running && s4_valid_reg && s4_ready && !walk_err_valid;
  wire s4_lists = s4_take && !s4_end && !s4_stop_row;
  assign advance = running && !walk_err_valid && (!s4_valid_reg || s4_ready);

  // The current list closes at the maximum or at the atom's last chunk, and
  // a list begun by spilled entries closes at the last chunk
  wire [LIST_CNT_W-1:0] first_count = reach_max ? LB_LIST_MAX[LIST_CNT_W-1:0] : total;
  wire [LIST_CNT_W-1:0] second_count = total - LB_LIST_MAX[LIST_CNT_W-1:0];
  wire close_first = s4_lists && (reach_max || (s4_last && total != 0));
  wire close_second = s4_lists && spill && s4_last;

  // A list needs its two header words and its entries
  wire [LIST_CNT_W:0] first_words = {1'b0, first_count} + HEAD_WORDS[LIST_CNT_W:0];
  wire [LIST_CNT_W:0] both_words = first_words + {1'b0, second_count} + HEAD_WORDS[LIST_CNT_W:0];
  wire first_full = close_first && room_hi_zero_reg && (room_lo_reg < first_words);
  wire second_full = close_second && room_hi_zero_reg && (room_lo_reg < both_words);
  wire commit_first = close_first && !first_full;
  wire commit_second = close_second && !first_full && !second_full;
  wire list_full = first_full || second_full;

  wire [LIST_CNT_W:0] commit_words = commit_second ? both_words :
      commit_first ? first_words : {(LIST_CNT_W + 1) {1'b0}};
  wire [LIST_CNT_W-1:0] commit_pairs = commit_second ? LB_LIST_MAX[LIST_CNT_W-1:0] + second_count :
      commit_first ? first_count : {LIST_CNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_buf_reg   <= 1'b0;
      fill_count_reg <= {LIST_CNT_W{1'b0}};
    end else if (s4_lists && !list_full) begin
      if (close_second) begin
        fill_count_reg <= {LIST_CNT_W{1'b0}};
      end else if (spill) begin
        fill_buf_reg   <= !fill_buf_reg;
        fill_count_reg <= second_count;
      end else if (close_first) begin
        fill_buf_reg   <= !fill_buf_reg;
        fill_count_reg <= {LIST_CNT_W{1'b0}};
      end else begin
        fill_count_reg <= total;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_first) begin
      list_atom_reg[fill_buf_reg]  <= s4_atom;
      list_count_reg[fill_buf_reg] <= first_count;
    end
    if (commit_second) begin
      list_atom_reg[!fill_buf_reg]  <= s4_atom;
      list_count_reg[!fill_buf_reg] <= second_count;
    end
  end

  // ==========================================================================
  // List buffer columns
  // ==========================================================================

  // Word w of a list sits in column w mod NUM_BANKS. Words 0 and 1 are the
  // header and the count, kept in registers, so columns 0 and 1 start one
  // row down. The spilled list starts at word 2, all in row 0.
  wire [LIST_CNT_W-1:0] fill_word = fill_count_reg + HEAD_WORDS[LIST_CNT_W-1:0];
  wire [LANE_W-1:0] tail_col = fill_word[LANE_W-1:0];
  wire [LIST_CNT_W-LANE_W-1:0] tail_row = fill_word[LIST_CNT_W-1:LANE_W];
  wire [NUM_BANKS*LIST_WORD_W-1:0] col_data[0:1];

  genvar c;
  genvar buffer;
  generate
    for (c = 0; c < NUM_BANKS; c = c + 1) begin : g_col
      localparam [LANE_W-1:0] COL = c;
      localparam [LIST_CNT_W-LANE_W-1:0] SHARED_ROW = (c < HEAD_WORDS) ? 1 : 0;

      wire [LANE_W-1:0] index = COL - tail_col;
      wire [LIST_CNT_W-1:0] index_wide = {{(LIST_CNT_W - LANE_W) {1'b0}}, index};
      wire [LIST_WORD_W-1:0] word = s4_entry_reg[index*LIST_WORD_W+:LIST_WORD_W];
      wire in_first = (index_wide < npass_wide) && (index_wide < room);
      wire in_second = (index_wide < npass_wide) && (index_wide >= room);
      // The row sums are taken whole and cut to the buffer rows, which every
      // row that is written or read within the list's words fits.
      /* verilator lint_off CMPCONST */
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LIST_CNT_W-LANE_W-1:0] fill_row = tail_row + {{(LIST_CNT_W - LANE_W - 1) {1'b0}}, COL < tail_col} -
          SHARED_ROW;
      wire [COPY_ROW_W-1:0] copy_row = copy_row_reg - SHARED_ROW[COPY_ROW_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_on CMPCONST */

      for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buf
        reg [LIST_WORD_W-1:0] cell_reg[0:LIST_ROWS-1];
        wire is_fill = (fill_buf_reg == buffer);
        wire write = s4_lists && (is_fill ? in_first : in_second);
        wire [LIST_ROW_W-1:0] write_row = is_fill ? fill_row[LIST_ROW_W-1:0] : {LIST_ROW_W{1'b0}};

        always @(posedge clk) begin
          if (write) begin
            cell_reg[write_row] <= word;
          end
        end

        assign col_data[buffer][c*LIST_WORD_W+:LIST_WORD_W] = cell_reg[copy_row[LIST_ROW_W-1:0]];
      end
    end
  endgenerate

  // ==========================================================================
  // Copy to the beat side
  // ==========================================================================

  // Closed lists go out in the order they closed, one buffer row a cycle
  wire copy_busy = closed_reg[copy_buf_reg];
  wire [LIST_CNT_W-1:0] copy_words = list_count_reg[copy_buf_reg] + HEAD_WORDS[LIST_CNT_W-1:0];
  wire [LIST_CNT_W-1:0] copy_done = {{(LIST_CNT_W - COPY_ROW_W) {1'b0}}, copy_row_reg} << LANE_W;
  wire [LIST_CNT_W-1:0] copy_left = copy_words - copy_done;
  wire copy_last = (copy_left <= NUM_BANKS[LIST_CNT_W-1:0]);
  wire copy_load = copy_busy && (!copy_valid_reg || out_ready);
  reg [NUM_BANKS*LIST_WORD_W-1:0] copy_row_words;

  always @(*) begin
    copy_row_words = col_data[copy_buf_reg];
    if (copy_row_reg == 0) begin
      copy_row_words[0+:LIST_WORD_W] = {CLASS_HEADER, list_atom_reg[copy_buf_reg]};
      copy_row_words[LIST_WORD_W+:LIST_WORD_W] = {
        {(LIST_WORD_W - LIST_CNT_W) {1'b0}}, list_count_reg[copy_buf_reg]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      closed_reg     <= 2'b00;
      copy_buf_reg   <= 1'b0;
      copy_row_reg   <= {COPY_ROW_W{1'b0}};
      copy_valid_reg <= 1'b0;
      copy_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (copy_load) begin
        copy_valid_reg <= 1'b1;
        copy_count_reg <= copy_last ? copy_left[COUNT_W-1:0] : NUM_BANKS[COUNT_W-1:0];
        copy_row_reg   <= copy_last ? {COPY_ROW_W{1'b0}} : copy_row_reg + 1'b1;
        if (copy_last) begin
          copy_buf_reg <= !copy_buf_reg;
        end
      end else if (out_ready) begin
        copy_valid_reg <= 1'b0;
      end
      if (commit_first) begin
        closed_reg[fill_buf_reg] <= 1'b1;
      end
      if (commit_second) begin
        closed_reg[!fill_buf_reg] <= 1'b1;
      end
      if (copy_load && copy_last) begin
        closed_reg[copy_buf_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (copy_load) begin
      copy_words_reg <= copy_row_words;
    end
  end

  vmd_list_builder_out #(
      .NUM_BANKS(NUM_BANKS)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_list_addr(start_list_addr),
      .drain          (drain),
      .in_valid       (copy_valid_reg),
      .in_ready       (out_ready),
      .in_count       (copy_count_reg),
      .in_words       (copy_words_reg),
      .flush          (state_reg == ST_FLUSH),
      .flushed        (out_flushed),
      .out_idle       (out_idle),
      .bwr_req_valid  (bwr_req_valid),
      .bwr_req_ready  (bwr_req_ready),
      .bwr_req_addr   (bwr_req_addr),
      .bwr_req_beats  (bwr_req_beats),
      .bwr_data_valid (bwr_data_valid),
      .bwr_data_ready (bwr_data_ready),
      .bwr_data       (bwr_data),
      .bwr_strb       (bwr_strb)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  // A stop finishes the lists before it, then the last partial beat, then
  // waits for every write response.
  always @(posedge clk) begin
    if (!rst_n || drain) begin
      state_reg     <= ST_IDLE;
      cause_reg     <= CAUSE_NONE;
      done_reg      <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      done_reg      <= 1'b0;
      err_valid_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_RUN;
            cause_reg <= CAUSE_NONE;
          end
        end
        ST_RUN: begin
          if (walk_err_valid) begin
            state_reg <= ST_LISTS;
            cause_reg <= walk_err_cause;
          end else if (s4_take && s4_end) begin
            state_reg <= ST_LISTS;
          end else if (s4_take && s4_stop_row) begin
            state_reg <= ST_LISTS;
            cause_reg <= s4_cause_reg;
          end else if (list_full) begin
            state_reg <= ST_LISTS;
            cause_reg <= CAUSE_LIST_FULL;
          end
        end
        ST_LISTS: begin
          if (closed_reg == 2'b00 && !copy_valid_reg) begin
            state_reg <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          if (out_flushed) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (wr_idle) begin
            state_reg     <= ST_IDLE;
            done_reg      <= (cause_reg == CAUSE_NONE);
            err_valid_reg <= (cause_reg != CAUSE_NONE);
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Capacity left and pairs written are kept as a low part that takes the
  // list's words and a high part that only steps, so that the capacity test
  // and the count update fit the cycle behind the list length add.
  wire [LOW_W:0] room_diff = {1'b0, room_lo_reg} - {1'b0, commit_words};
  wire room_borrow = room_diff[LOW_W];
  wire [LOW_W:0] pairs_sum = {1'b0, pairs_lo_reg} + {{(LOW_W - LIST_CNT_W + 1) {1'b0}}, commit_pairs};
  wire [HIGH_W-1:0] room_hi_less = room_hi_reg - 1'b1;
  wire [HIGH_W-1:0] pairs_hi_more = pairs_hi_reg + 1'b1;
  wire [31:0] nlists_one = nlists_reg + 32'd1;
  wire [31:0] nlists_two = nlists_reg + 32'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      excl_reg         <= 1'b0;
      atom_count_reg   <= {ATOM_CNT_W{1'b0}};
      room_lo_reg      <= {LOW_W{1'b0}};
      room_hi_reg      <= {HIGH_W{1'b0}};
      room_hi_zero_reg <= 1'b1;
      nlists_reg       <= 32'd0;
      pairs_lo_reg     <= {LOW_W{1'b0}};
      pairs_hi_reg     <= {HIGH_W{1'b0}};
    end else if (start && state_reg == ST_IDLE) begin
      excl_reg         <= start_excl;
      atom_count_reg   <= atom_count;
      room_lo_reg      <= start_capacity[LOW_W-1:0];
      room_hi_reg      <= start_capacity[CAP_W-1:LOW_W];
      room_hi_zero_reg <= (start_capacity[CAP_W-1:LOW_W] == 0);
      nlists_reg       <= 32'd0;
      pairs_lo_reg     <= {LOW_W{1'b0}};
      pairs_hi_reg     <= {HIGH_W{1'b0}};
    end else begin
      room_lo_reg  <= room_diff[LOW_W-1:0];
      pairs_lo_reg <= pairs_sum[LOW_W-1:0];
      if (room_borrow) begin
        room_hi_reg      <= room_hi_less;
        room_hi_zero_reg <= (room_hi_reg == 1);
      end
      if (pairs_sum[LOW_W]) begin
        pairs_hi_reg <= pairs_hi_more;
      end
      if (commit_second) begin
        nlists_reg <= nlists_two;
      end else if (commit_first) begin
        nlists_reg <= nlists_one;
      end
    end
  end

  assign done      = done_reg && rst_n;
  assign err_valid = err_valid_reg && rst_n;
  assign err_cause = cause_reg;
  assign nlists    = nlists_reg;
  assign npairs    = {pairs_hi_reg, pairs_lo_reg};
  assign pack_idle = (state_reg == ST_IDLE) && out_idle;

endmodule
