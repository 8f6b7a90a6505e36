// ============================================================================
// vmd_halo_import.v : halo force import, index and record walker
// ============================================================================

module vmd_halo_import (
    clk,
    rst_n,
    drain,
    start,
    count,
    rec_addr,
    idx_addr,
    atom_count,
    idx_req_valid,
    idx_req_ready,
    idx_req_addr,
    idx_req_beats,
    idx_valid,
    idx_ready,
    idx_data,
    idx_err,
    rec_req_valid,
    rec_req_ready,
    rec_req_addr,
    rec_req_beats,
    rec_valid,
    rec_ready,
    rec_data,
    rec_err,
    add_valid,
    add_ready,
    add_con,
    done,
    err_valid,
    err_cause,
    idle
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  // Index buffer of 32 beats, landed in the RAM or moved on to two flop
  // entries ahead of the word stage
  localparam IBUF_BEATS = 32;
  localparam IBUF_ADDR_W = 5;
  localparam IBUF_CNT_W = 6;
  localparam STAGE_DEPTH = 2;
  localparam STAGE_CNT_W = 2;
  localparam REC_DEPTH = 2;
  localparam REC_CNT_W = 2;
  localparam ENTRY_W = BEAT_W + 1;
  localparam ENTRY_ERR_BIT = BEAT_W;

  // Record buffer entries keep the fields of an add, two records and the
  // read response
  localparam PART_W = 3 * FORCE_W + FLAGS_W;
  localparam PART_FX_LSB = 0;
  localparam PART_FY_LSB = FORCE_W;
  localparam PART_FZ_LSB = 2 * FORCE_W;
  localparam PART_FLAGS_LSB = 3 * FORCE_W;
  localparam REC_ENTRY_W = 2 * PART_W + 1;
  localparam REC_ERR_BIT = 2 * PART_W;

  // Jobs end on 1 KB blocks of 16 beats
  localparam JOB_W = 5;
  localparam OFF_W = 4;
  localparam BLOCK_LSB = 10;
  localparam BLOCK_LO_W = 32 - BLOCK_LSB;
  localparam BLOCK_HI_W = ADDR_W - 32;

  // Beat counts: up to 2,048 index beats and 32,768 record beats
  localparam IDX_LEFT_W = 12;
  localparam REC_LEFT_W = 16;
  localparam WORD_IDX_W = 5;
  localparam RECS_PER_IDX_LOG2 = 4;

  // States
  localparam STATE_W = 2;
  localparam ST_IDLE = 2'd0;
  localparam ST_RUN = 2'd1;
  localparam ST_FAIL = 2'd2;
  localparam ST_STOP = 2'd3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire drain;

  // Job
  input wire start;
  input wire [IMPORT_COUNT_W-1:0] count;
  // Both addresses are 64-byte aligned, as the engine refuses others.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] rec_addr;
  input wire [ADDR_W-1:0] idx_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ATOM_CNT_W-1:0] atom_count;

  // Index reads
  output wire idx_req_valid;
  input wire idx_req_ready;
  output wire [ADDR_W-1:0] idx_req_addr;
  output wire [JOB_BEATS_W-1:0] idx_req_beats;
  input wire idx_valid;
  output wire idx_ready;
  input wire [BEAT_W-1:0] idx_data;
  input wire idx_err;

  // Record reads
  output wire rec_req_valid;
  input wire rec_req_ready;
  output wire [ADDR_W-1:0] rec_req_addr;
  output wire [JOB_BEATS_W-1:0] rec_req_beats;
  input wire rec_valid;
  output wire rec_ready;
  // An add takes the low 48 bits of each component and the overflow bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BEAT_W-1:0] rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rec_err;

  // Adds
  output wire add_valid;
  input wire add_ready;
  output wire [CON_W-1:0] add_con;

  // Status
  output wire done;
  output wire err_valid;
  output wire [CAUSE_W-1:0] err_cause;
  output wire idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  reg  [       STATE_W-1:0] state_reg;
  reg  [       STATE_W-1:0] state_next;
  reg  [    ATOM_CNT_W-1:0] atom_count_reg;
  wire                      busy;
  wire                      running;
  wire                      begin_job;
  wire                      live;

  // Index job issue
  reg  [    BLOCK_HI_W-1:0] idx_hi_reg;
  reg  [    BLOCK_LO_W-1:0] idx_lo_reg;
  reg  [         OFF_W-1:0] idx_off_reg;
  reg  [    IDX_LEFT_W-1:0] idx_left_reg;
  reg  [    IBUF_CNT_W-1:0] idx_space_reg;
  reg  [    IBUF_CNT_W-1:0] idx_space_next;
  reg                       idx_req_valid_reg;
  reg  [        ADDR_W-1:0] idx_req_addr_reg;
  reg  [         JOB_W-1:0] idx_req_beats_reg;
  wire [         JOB_W-1:0] idx_to_boundary;
  wire                      idx_left_short;
  wire [         JOB_W-1:0] idx_job_beats;
  wire [         JOB_W-1:0] idx_off_sum;
  wire                      idx_issue;
  wire                      idx_accept;
  wire [    IDX_LEFT_W-1:0] idx_beats_total;

  // Record job issue
  reg  [    BLOCK_HI_W-1:0] rec_hi_reg;
  reg  [    BLOCK_LO_W-1:0] rec_lo_reg;
  reg  [         OFF_W-1:0] rec_off_reg;
  reg  [    REC_LEFT_W-1:0] rec_left_reg;
  reg  [    REC_LEFT_W-1:0] rec_room_reg;
  reg  [    REC_LEFT_W-1:0] rec_room_next;
  reg                       rec_req_valid_reg;
  reg  [        ADDR_W-1:0] rec_req_addr_reg;
  reg  [         JOB_W-1:0] rec_req_beats_reg;
  wire [         JOB_W-1:0] rec_to_boundary;
  wire                      rec_left_short;
  wire [         JOB_W-1:0] rec_left_cap;
  wire                      rec_room_short;
  wire [         JOB_W-1:0] rec_job_beats;
  wire [         JOB_W-1:0] rec_off_sum;
  wire                      rec_issue;
  wire [    REC_LEFT_W-1:0] rec_beats_total;

  // Index buffer
  reg  [   IBUF_ADDR_W-1:0] ibuf_wr_ptr_reg;
  reg  [   IBUF_ADDR_W-1:0] ibuf_rd_ptr_reg;
  reg  [    IBUF_CNT_W-1:0] ibuf_landed_reg;
  reg  [    IBUF_BEATS-1:0] ibuf_err_reg;
  reg                       ibuf_read_reg;
  reg                       ibuf_read_err_reg;
  reg  [   STAGE_CNT_W-1:0] stage_cnt_reg;
  wire                      idx_take;
  wire                      ibuf_read;
  wire [        BEAT_W-1:0] ibuf_rd_data;
  wire                      ibeat_valid;
  wire [       ENTRY_W-1:0] ibeat_entry;
  wire                      ibeat_pop;
  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      stage_in_ready;
  wire [   STAGE_CNT_W-1:0] stage_count;
  wire [     REC_CNT_W-1:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word stage
  reg  [IMPORT_COUNT_W-1:0] word_left_reg;
  reg  [    WORD_IDX_W-1:0] word_idx_reg;
  reg                       word_valid_reg;
  reg  [        ATOM_W-1:0] word_atom_reg;
  reg                       word_err_reg;
  reg                       word_format_reg;
  reg                       word_range_reg;
  reg                       word_last_reg;
  wire [    IDX_WORD_W-1:0] beat_word         [0:IDX_WORDS_PER_BEAT-1];
  wire [    IDX_WORD_W-1:0] word;
  wire                      word_last;
  wire                      word_take;

  // Join stage and add register
  wire                      rec_head_valid;
  wire [   REC_ENTRY_W-1:0] rec_entry;
  wire [   REC_ENTRY_W-1:0] rec_head;
  wire                      rec_fifo_ready;
  wire                      rec_take;
  reg                       rec_half_reg;
  wire [        PART_W-1:0] record;
  wire                      out_free;
  wire                      join_fire;
  wire                      join_axi_bad;
  wire                      join_bad;
  wire                      join_pass;
  wire                      join_fail;
  wire                      rec_pop;
  reg                       add_valid_reg;
  reg  [         CON_W-1:0] add_con_reg;
  reg                       add_last_reg;
  wire                      add_fire;

  // Status
  reg                       done_reg;
  reg                       err_valid_reg;
  reg  [       CAUSE_W-1:0] err_cause_reg;

  // ==========================================================================
  // Control state
  // ==========================================================================

  assign busy      = (state_reg != ST_IDLE);
  assign running   = (state_reg == ST_RUN);
  assign begin_job = (state_reg == ST_IDLE) && start && !drain;
  assign live      = rst_n && !drain;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_RUN;
        end
      end
      ST_RUN: begin
        if (join_fail) begin
          state_next = ST_FAIL;
        end else if (add_fire && add_last_reg) begin
          state_next = ST_IDLE;
        end
      end
      // The stop is reported once the adds before it have been taken.
      ST_FAIL: begin
        if (out_free) begin
          state_next = ST_STOP;
        end
      end
      default: begin
        state_next = state_reg;
      end
    endcase
    if (drain) begin
      state_next = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (begin_job) begin
      atom_count_reg <= atom_count;
    end
  end

  // ==========================================================================
  // Index jobs
  // ==========================================================================

  // A job runs to the end of its 1 KB block or to the last beat, and is issued
  // only once the buffer has room reserved for all of its beats.
  assign idx_to_boundary = SLOT_BEATS[JOB_W-1:0] - {1'b0, idx_off_reg};
  assign idx_left_short = (idx_left_reg[IDX_LEFT_W-1:JOB_W] == 0) &&
      (idx_left_reg[JOB_W-1:0] < idx_to_boundary);
  assign idx_job_beats = idx_left_short ? idx_left_reg[JOB_W-1:0] : idx_to_boundary;
  assign idx_off_sum = {1'b0, idx_off_reg} + idx_job_beats;
  assign idx_issue = running && !idx_req_valid_reg && (idx_left_reg != 0) &&
      ({1'b0, idx_job_beats} <= idx_space_reg);
  assign idx_accept = idx_req_valid_reg && idx_req_ready;
  assign idx_beats_total = count[IMPORT_COUNT_W-1:WORD_IDX_W] +
      {{(IDX_LEFT_W - 1) {1'b0}}, |count[WORD_IDX_W-1:0]};

  // Space is taken at issue and given back once the word stage has taken the
  // last word of a beat, so the flop entries count against the 32 beats.
  always @(*) begin
    idx_space_next = idx_space_reg;
    if (idx_issue) begin
      idx_space_next = idx_space_next - {1'b0, idx_job_beats};
    end
    if (ibeat_pop) begin
      idx_space_next = idx_space_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      idx_left_reg      <= {IDX_LEFT_W{1'b0}};
      idx_space_reg     <= IBUF_BEATS[IBUF_CNT_W-1:0];
      idx_req_valid_reg <= 1'b0;
    end else if (begin_job) begin
      idx_left_reg  <= idx_beats_total;
      idx_space_reg <= IBUF_BEATS[IBUF_CNT_W-1:0];
    end else begin
      idx_space_reg <= idx_space_next;
      if (idx_issue) begin
        idx_left_reg      <= idx_left_reg - {{(IDX_LEFT_W - JOB_W) {1'b0}}, idx_job_beats};
        idx_req_valid_reg <= 1'b1;
      end else if (idx_req_ready) begin
        idx_req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (begin_job) begin
      idx_hi_reg  <= idx_addr[ADDR_W-1:32];
      idx_lo_reg  <= idx_addr[31:BLOCK_LSB];
      idx_off_reg <= idx_addr[BLOCK_LSB-1:BEAT_BYTES_LOG2];
    end else if (idx_issue) begin
      idx_req_addr_reg  <= {idx_hi_reg, idx_lo_reg, idx_off_reg, {BEAT_BYTES_LOG2{1'b0}}};
      idx_req_beats_reg <= idx_job_beats;
      idx_off_reg       <= idx_off_sum[OFF_W-1:0];
      if (idx_off_sum[OFF_W]) begin
        idx_lo_reg <= idx_lo_reg + 1'b1;
        if (&idx_lo_reg) begin
          idx_hi_reg <= idx_hi_reg + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Record jobs
  // ==========================================================================

  // Room counts the record beats whose positions lie in accepted index jobs
  // and that no record job has asked for yet. Sixteen record beats belong to
  // each index beat.
  assign rec_to_boundary = SLOT_BEATS[JOB_W-1:0] - {1'b0, rec_off_reg};
  assign rec_left_short = (rec_left_reg[REC_LEFT_W-1:JOB_W] == 0) &&
      (rec_left_reg[JOB_W-1:0] < rec_to_boundary);
  assign rec_left_cap = rec_left_short ? rec_left_reg[JOB_W-1:0] : rec_to_boundary;
  assign rec_room_short = (rec_room_reg[REC_LEFT_W-1:JOB_W] == 0) &&
      (rec_room_reg[JOB_W-1:0] < rec_left_cap);
  assign rec_job_beats = rec_room_short ? rec_room_reg[JOB_W-1:0] : rec_left_cap;
  assign rec_off_sum = {1'b0, rec_off_reg} + rec_job_beats;
  assign rec_issue = running && !rec_req_valid_reg && (rec_left_reg != 0) && (rec_room_reg != 0);
  assign rec_beats_total = count[IMPORT_COUNT_W-1:1] + {{(REC_LEFT_W - 1) {1'b0}}, count[0]};

  always @(*) begin
    rec_room_next = rec_room_reg;
    if (idx_accept) begin
      rec_room_next = rec_room_next +
          {{(REC_LEFT_W - JOB_W - RECS_PER_IDX_LOG2) {1'b0}}, idx_req_beats_reg,
           {RECS_PER_IDX_LOG2{1'b0}}};
    end
    if (rec_issue) begin
      rec_room_next = rec_room_next - {{(REC_LEFT_W - JOB_W) {1'b0}}, rec_job_beats};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      rec_left_reg      <= {REC_LEFT_W{1'b0}};
      rec_room_reg      <= {REC_LEFT_W{1'b0}};
      rec_req_valid_reg <= 1'b0;
    end else if (begin_job) begin
      rec_left_reg <= rec_beats_total;
      rec_room_reg <= {REC_LEFT_W{1'b0}};
    end else begin
      rec_room_reg <= rec_room_next;
      if (rec_issue) begin
        rec_left_reg      <= rec_left_reg - {{(REC_LEFT_W - JOB_W) {1'b0}}, rec_job_beats};
        rec_req_valid_reg <= 1'b1;
      end else if (rec_req_ready) begin
        rec_req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (begin_job) begin
      rec_hi_reg  <= rec_addr[ADDR_W-1:32];
      rec_lo_reg  <= rec_addr[31:BLOCK_LSB];
      rec_off_reg <= rec_addr[BLOCK_LSB-1:BEAT_BYTES_LOG2];
    end else if (rec_issue) begin
      rec_req_addr_reg  <= {rec_hi_reg, rec_lo_reg, rec_off_reg, {BEAT_BYTES_LOG2{1'b0}}};
      rec_req_beats_reg <= rec_job_beats;
      rec_off_reg       <= rec_off_sum[OFF_W-1:0];
      if (rec_off_sum[OFF_W]) begin
        rec_lo_reg <= rec_lo_reg + 1'b1;
        if (&rec_lo_reg) begin
          rec_hi_reg <= rec_hi_reg + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Index buffer
  // ==========================================================================

  // Every index beat lands in space reserved for it, so the port stays ready
  // while a job is open.
  assign idx_take = idx_valid && idx_ready;
  assign ibuf_read = running && (ibuf_landed_reg != 0) && (stage_cnt_reg != STAGE_DEPTH[STAGE_CNT_W-1:0]);

  vmd_ram_1r1w #(
      .DEPTH (IBUF_BEATS),
      .WIDTH (BEAT_W),
      .ADDR_W(IBUF_ADDR_W)
  ) u_index_ram (
      .clk    (clk),
      .rd_en  (ibuf_read),
      .rd_addr(ibuf_rd_ptr_reg),
      .rd_data(ibuf_rd_data),
      .wr_en  (idx_take),
      .wr_addr(ibuf_wr_ptr_reg),
      .wr_data(idx_data)
  );

  always @(posedge clk) begin
    if (!rst_n || drain || begin_job) begin
      ibuf_wr_ptr_reg <= {IBUF_ADDR_W{1'b0}};
      ibuf_rd_ptr_reg <= {IBUF_ADDR_W{1'b0}};
      ibuf_landed_reg <= {IBUF_CNT_W{1'b0}};
      ibuf_read_reg   <= 1'b0;
      stage_cnt_reg   <= {STAGE_CNT_W{1'b0}};
    end else begin
      ibuf_read_reg <= ibuf_read;
      if (idx_take) begin
        ibuf_wr_ptr_reg <= ibuf_wr_ptr_reg + 1'b1;
      end
      if (ibuf_read) begin
        ibuf_rd_ptr_reg <= ibuf_rd_ptr_reg + 1'b1;
      end
      if (idx_take && !ibuf_read) begin
        ibuf_landed_reg <= ibuf_landed_reg + 1'b1;
      end else if (ibuf_read && !idx_take) begin
        ibuf_landed_reg <= ibuf_landed_reg - 1'b1;
      end
      if (ibuf_read && !ibeat_pop) begin
        stage_cnt_reg <= stage_cnt_reg + 1'b1;
      end else if (ibeat_pop && !ibuf_read) begin
        stage_cnt_reg <= stage_cnt_reg - 1'b1;
      end
    end
  end

  // Read response of each buffered beat, beside the RAM
  always @(posedge clk) begin
    if (idx_take) begin
      ibuf_err_reg[ibuf_wr_ptr_reg] <= idx_err;
    end
    if (ibuf_read) begin
      ibuf_read_err_reg <= ibuf_err_reg[ibuf_rd_ptr_reg];
    end
  end

  // Beats read from the RAM wait here for the word stage. The RAM word is
  // valid in the cycle after the read only, so it is pushed at once, and
  // reads are issued only with room for every beat in flight.
  vmd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(STAGE_DEPTH),
      .CNT_W(STAGE_CNT_W)
  ) u_index_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain || begin_job),
      .in_valid (ibuf_read_reg),
      .in_ready (stage_in_ready),
      .in_data  ({ibuf_read_err_reg, ibuf_rd_data}),
      .out_valid(ibeat_valid),
      .out_ready(ibeat_pop),
      .out_data (ibeat_entry),
      .count    (stage_count)
  );

  // ==========================================================================
  // Word stage
  // ==========================================================================

  // Word k of a beat sits in bits 16k+15:16k. Both index checks are made
  // here, so the join stage reads them from flops.
  genvar word_pos;
  generate
    for (word_pos = 0; word_pos < IDX_WORDS_PER_BEAT; word_pos = word_pos + 1) begin : g_word
      assign beat_word[word_pos] = ibeat_entry[word_pos*IDX_WORD_W+:IDX_WORD_W];
    end
  endgenerate

  assign word = beat_word[word_idx_reg];
  assign word_last = (word_left_reg == {{(IMPORT_COUNT_W - 1) {1'b0}}, 1'b1});
  assign word_take = running && ibeat_valid && (word_left_reg != 0) && (!word_valid_reg || join_pass);
  assign ibeat_pop = word_take && (word_last || &word_idx_reg);

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      word_left_reg  <= {IMPORT_COUNT_W{1'b0}};
      word_idx_reg   <= {WORD_IDX_W{1'b0}};
      word_valid_reg <= 1'b0;
    end else if (begin_job) begin
      word_left_reg  <= count;
      word_idx_reg   <= {WORD_IDX_W{1'b0}};
      word_valid_reg <= 1'b0;
    end else begin
      if (word_take) begin
        word_left_reg  <= word_left_reg - 1'b1;
        word_idx_reg   <= word_idx_reg + 1'b1;
        word_valid_reg <= 1'b1;
      end else if (join_pass) begin
        word_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (word_take) begin
      word_atom_reg   <= word[ATOM_W-1:0];
      word_err_reg    <= ibeat_entry[ENTRY_ERR_BIT];
      word_format_reg <= (word[IDX_WORD_W-1:IDX_FLAGS_LSB] != 0);
      word_range_reg  <= ({1'b0, word[ATOM_W-1:0]} >= atom_count_reg);
      word_last_reg   <= word_last;
    end
  end

  // ==========================================================================
  // Record beats
  // ==========================================================================

  assign rec_take = rec_valid && rec_ready;

  genvar half;
  generate
    for (half = 0; half < FRECS_PER_BEAT; half = half + 1) begin : g_half
      assign rec_entry[half*PART_W+PART_FX_LSB+:FORCE_W] = rec_data[half*RECORD_W+FREC_FX_LSB+:FORCE_W];
      assign rec_entry[half*PART_W+PART_FY_LSB+:FORCE_W] = rec_data[half*RECORD_W+FREC_FY_LSB+:FORCE_W];
      assign rec_entry[half*PART_W+PART_FZ_LSB+:FORCE_W] = rec_data[half*RECORD_W+FREC_FZ_LSB+:FORCE_W];
      assign rec_entry[half*PART_W+PART_FLAGS_LSB+:FLAGS_W] =
          rec_data[half*RECORD_W+FREC_FLAGS_LSB+:FLAGS_W];
    end
  endgenerate
  assign rec_entry[REC_ERR_BIT] = rec_err;

  vmd_fifo #(
      .WIDTH(REC_ENTRY_W),
      .DEPTH(REC_DEPTH),
      .CNT_W(REC_CNT_W)
  ) u_record_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain || begin_job),
      .in_valid (rec_take),
      .in_ready (rec_fifo_ready),
      .in_data  (rec_entry),
      .out_valid(rec_head_valid),
      .out_ready(rec_pop),
      .out_data (rec_head),
      .count    (rec_count)
  );

  // ==========================================================================
  // Join stage
  // ==========================================================================

  // Position k waits for both its index word and its record, so the first
  // failing position and its cause do not depend on which read lands first.
  assign record       = rec_half_reg ? rec_head[PART_W+:PART_W] : rec_head[0+:PART_W];
  assign out_free     = !add_valid_reg || add_ready;
  assign join_fire    = running && word_valid_reg && rec_head_valid && out_free;
  assign join_axi_bad = word_err_reg || rec_head[REC_ERR_BIT];
  assign join_bad     = join_axi_bad || word_format_reg || word_range_reg;
  assign join_pass    = join_fire && !join_bad;
  assign join_fail    = join_fire && join_bad;
  assign rec_pop      = join_pass && (rec_half_reg || word_last_reg);
  assign add_fire     = add_valid_reg && add_ready;

  always @(posedge clk) begin
    if (!rst_n || drain || begin_job) begin
      rec_half_reg <= 1'b0;
    end else if (join_pass) begin
      rec_half_reg <= !rec_half_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      add_valid_reg <= 1'b0;
      add_last_reg  <= 1'b0;
    end else if (join_pass) begin
      add_valid_reg <= 1'b1;
      add_last_reg  <= word_last_reg;
    end else if (add_ready) begin
      add_valid_reg <= 1'b0;
      add_last_reg  <= 1'b0;
    end
  end

  // Add register
  always @(posedge clk) begin
    if (join_pass) begin
      add_con_reg[CON_ATOM_LSB+:ATOM_W]   <= word_atom_reg;
      add_con_reg[CON_FX_LSB+:FORCE_W]    <= record[PART_FX_LSB+:FORCE_W];
      add_con_reg[CON_FY_LSB+:FORCE_W]    <= record[PART_FY_LSB+:FORCE_W];
      add_con_reg[CON_FZ_LSB+:FORCE_W]    <= record[PART_FZ_LSB+:FORCE_W];
      add_con_reg[CON_FLAGS_LSB+:FLAGS_W] <= record[PART_FLAGS_LSB+:FLAGS_W];
    end
  end

  // ==========================================================================
  // Completion and stop
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      done_reg      <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      done_reg      <= running && add_fire && add_last_reg;
      err_valid_reg <= (state_reg == ST_FAIL) && out_free;
    end
  end

  // A failing beat outranks both checks of the word.
  always @(posedge clk) begin
    if (join_fail) begin
      if (join_axi_bad) begin
        err_cause_reg <= CAUSE_AXI_READ;
      end else if (word_format_reg) begin
        err_cause_reg <= CAUSE_LIST_FORMAT;
      end else begin
        err_cause_reg <= CAUSE_INDEX;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign idx_req_valid = live && idx_req_valid_reg;
  assign idx_req_addr  = idx_req_addr_reg;
  assign idx_req_beats = {{(JOB_BEATS_W - JOB_W) {1'b0}}, idx_req_beats_reg};
  assign idx_ready     = live && busy;

  assign rec_req_valid = live && rec_req_valid_reg;
  assign rec_req_addr  = rec_req_addr_reg;
  assign rec_req_beats = {{(JOB_BEATS_W - JOB_W) {1'b0}}, rec_req_beats_reg};
  assign rec_ready     = live && busy && rec_fifo_ready;

  assign add_valid     = live && add_valid_reg;
  assign add_con       = add_con_reg;

  assign done          = rst_n && done_reg;
  assign err_valid     = rst_n && err_valid_reg;
  assign err_cause     = err_cause_reg;
  assign idle          = !busy;

endmodule
