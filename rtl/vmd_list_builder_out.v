// ============================================================================
// vmd_list_builder_out.v : list beats, write jobs and write data
// ============================================================================

module vmd_list_builder_out (
    clk,
    rst_n,
    start,
    start_list_addr,
    drain,
    in_valid,
    in_ready,
    in_count,
    in_words,
    flush,
    flushed,
    out_idle,
    bwr_req_valid,
    bwr_req_ready,
    bwr_req_addr,
    bwr_req_beats,
    bwr_data_valid,
    bwr_data_ready,
    bwr_data,
    bwr_strb
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam COUNT_W = $clog2(NUM_BANKS + 1);
  localparam IN_W = NUM_BANKS * LIST_WORD_W;
  localparam SOURCE_W = $clog2(NUM_BANKS);
  localparam WORD_IDX_W = $clog2(WORDS_PER_BEAT);
  localparam FILL_W = WORD_IDX_W + 1;
  localparam BUF_IDX_W = $clog2(LB_OUT_BEATS);
  localparam PTR_W = BUF_IDX_W + 1;
  localparam STAGE_W = BEAT_W + 1;
  localparam STAGE_CNT_W = 2;
  localparam HALF_W = ADDR_W / 2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [ADDR_W-1:0] start_list_addr;
  input wire drain;

  // List words in order, word k at bit 16k
  input wire in_valid;
  output wire in_ready;
  input wire [COUNT_W-1:0] in_count;
  input wire [NUM_BANKS*LIST_WORD_W-1:0] in_words;

  // Flush closes the last partial beat
  input wire flush;
  output wire flushed;
  output wire out_idle;

  // Write client
  output wire bwr_req_valid;
  input wire bwr_req_ready;
  output wire [ADDR_W-1:0] bwr_req_addr;
  output wire [JOB_BEATS_W-1:0] bwr_req_beats;
  output wire bwr_data_valid;
  input wire bwr_data_ready;
  output wire [BEAT_W-1:0] bwr_data;
  output wire [STRB_W-1:0] bwr_strb;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Beat assembly
  reg                       running_reg;
  reg     [ WORD_IDX_W-1:0] fill_reg;
  reg     [     BEAT_W-1:0] gather_reg;
  reg     [       IN_W-1:0] live_words;
  reg     [     BEAT_W-1:0] rotated;
  reg     [     BEAT_W-1:0] merged;
  reg     [   SOURCE_W-1:0] source;
  reg                       flush_done_reg;
  reg                       partial_valid_reg;
  reg     [      PTR_W-1:0] partial_ptr_reg;
  reg     [ WORD_IDX_W-1:0] partial_words_reg;

  // Buffer pointers: written, in accepted jobs, read and handed over
  reg     [      PTR_W-1:0] wr_ptr_reg;
  reg     [      PTR_W-1:0] acc_ptr_reg;
  reg     [      PTR_W-1:0] rd_ptr_reg;
  reg     [      PTR_W-1:0] sent_ptr_reg;

  // Job offer
  reg                       req_valid_reg;
  reg     [      PTR_W-1:0] req_beats_reg;
  reg     [     HALF_W-1:0] addr_lo_reg;
  reg     [     HALF_W-1:0] addr_hi_reg;
  reg                       carry_reg;

  // Read side
  reg                       rd_pending_reg;
  reg                       rd_partial_reg;

  wire    [      PTR_W-1:0] used = wr_ptr_reg - rd_ptr_reg;
  wire    [      PTR_W-1:0] unassigned = wr_ptr_reg - acc_ptr_reg;
  wire    [      PTR_W-1:0] owed = acc_ptr_reg - rd_ptr_reg;
  wire                      room = (used != LB_OUT_BEATS[PTR_W-1:0]);
  wire    [     FILL_W-1:0] fill_sum = {1'b0, fill_reg} + {{(FILL_W - COUNT_W) {1'b0}}, in_count};
  wire                      in_fire = in_valid && in_ready;
  wire                      beat_full = in_fire && fill_sum[WORD_IDX_W];
  wire                      flush_write;
  wire                      buf_write;
  wire    [     BEAT_W-1:0] buf_wdata;
  wire    [     BEAT_W-1:0] buf_rdata;
  wire                      req_accept;
  wire                      rd_en;
  wire                      stage_pop;
  wire                      stage_valid;
  wire    [    STAGE_W-1:0] stage_head;
  wire    [STAGE_CNT_W-1:0] stage_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       HALF_W:0] addr_step;
  wire    [       HALF_W:0] addr_lo_sum;
  integer                   p;

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  // Words at or past the count hold what the list buffers last held there,
  // unknown after power-up. They enter as zero, so that every word of a beat
  // is defined, also where the flush sends it with its strobes low.
  always @(*) begin
    for (p = 0; p < NUM_BANKS; p = p + 1) begin
      live_words[p*LIST_WORD_W+:LIST_WORD_W] = (p < in_count) ?
          in_words[p*LIST_WORD_W+:LIST_WORD_W] : {LIST_WORD_W{1'b0}};
    end
  end

  // Word k of the input lands at position fill + k of the beat, and the words
  // past the end of the beat start the next one. The other positions take
  // copies of input words, which later words or the flush strobes leave out.
  always @(*) begin
    for (p = 0; p < WORDS_PER_BEAT; p = p + 1) begin
      source = p[SOURCE_W-1:0] - fill_reg[SOURCE_W-1:0];
      rotated[p*LIST_WORD_W+:LIST_WORD_W] = live_words[source*LIST_WORD_W+:LIST_WORD_W];
      merged[p*LIST_WORD_W+:LIST_WORD_W] = (p < fill_reg) ?
          gather_reg[p*LIST_WORD_W+:LIST_WORD_W] : rotated[p*LIST_WORD_W+:LIST_WORD_W];
    end
  end

  assign in_ready = running_reg && !drain && !flush && room;
  assign flush_write = running_reg && !drain && flush && !flush_done_reg && (fill_reg != 0) && room;
  assign buf_write = beat_full || flush_write;
  assign buf_wdata = flush_write ? gather_reg : merged;

  always @(posedge clk) begin
    if (in_fire) begin
      gather_reg <= beat_full ? rotated : merged;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg       <= 1'b0;
      fill_reg          <= {WORD_IDX_W{1'b0}};
      flush_done_reg    <= 1'b0;
      partial_valid_reg <= 1'b0;
      partial_ptr_reg   <= {PTR_W{1'b0}};
      partial_words_reg <= {WORD_IDX_W{1'b0}};
      wr_ptr_reg        <= {PTR_W{1'b0}};
    end else if (drain) begin
      running_reg    <= 1'b0;
      fill_reg       <= {WORD_IDX_W{1'b0}};
      flush_done_reg <= 1'b0;
      wr_ptr_reg     <= acc_ptr_reg;
    end else if (start) begin
      running_reg       <= 1'b1;
      fill_reg          <= {WORD_IDX_W{1'b0}};
      flush_done_reg    <= 1'b0;
      partial_valid_reg <= 1'b0;
    end else begin
      if (in_fire) begin
        fill_reg <= fill_sum[WORD_IDX_W-1:0];
      end
      if (buf_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (flush_write) begin
        partial_valid_reg <= 1'b1;
        partial_ptr_reg   <= wr_ptr_reg;
        partial_words_reg <= fill_reg;
        fill_reg          <= {WORD_IDX_W{1'b0}};
      end
      if (running_reg && flush && (fill_reg == 0 || flush_write)) begin
        flush_done_reg <= 1'b1;
      end
      if (flushed) begin
        running_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Beat buffer
  // ==========================================================================

  vmd_ram_1r1w #(
      .DEPTH (LB_OUT_BEATS),
      .WIDTH (BEAT_W),
      .ADDR_W(BUF_IDX_W)
  ) u_beats (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_reg[BUF_IDX_W-1:0]),
      .rd_data(buf_rdata),
      .wr_en  (buf_write),
      .wr_addr(wr_ptr_reg[BUF_IDX_W-1:0]),
      .wr_data(buf_wdata)
  );

  // ==========================================================================
  // Write jobs
  // ==========================================================================

  // A job covers every beat written and not yet offered. The high address
  // half takes the carry one cycle after an accept, and no job is offered in
  // that cycle.
  assign req_accept = req_valid_reg && bwr_req_ready && !drain;
  assign addr_step = {
    {(HALF_W + 1 - PTR_W - BEAT_BYTES_LOG2) {1'b0}}, req_beats_reg, {BEAT_BYTES_LOG2{1'b0}}
  };
  assign addr_lo_sum = {1'b0, addr_lo_reg} + addr_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      req_beats_reg <= {PTR_W{1'b0}};
      acc_ptr_reg   <= {PTR_W{1'b0}};
      carry_reg     <= 1'b0;
    end else if (drain) begin
      req_valid_reg <= 1'b0;
      carry_reg     <= 1'b0;
    end else if (start) begin
      addr_lo_reg <= start_list_addr[HALF_W-1:0];
      addr_hi_reg <= start_list_addr[ADDR_W-1:HALF_W];
      carry_reg   <= 1'b0;
    end else begin
      carry_reg <= 1'b0;
      if (carry_reg) begin
        addr_hi_reg <= addr_hi_reg + 1'b1;
      end
      if (req_accept) begin
        req_valid_reg <= 1'b0;
        acc_ptr_reg   <= acc_ptr_reg + req_beats_reg;
        addr_lo_reg   <= addr_lo_sum[HALF_W-1:0];
        carry_reg     <= addr_lo_sum[HALF_W];
      end else if (!req_valid_reg && running_reg && unassigned != 0 && !carry_reg) begin
        req_valid_reg <= 1'b1;
        req_beats_reg <= unassigned;
      end
    end
  end

  assign bwr_req_valid = rst_n && req_valid_reg && !drain;
  assign bwr_req_addr = {addr_hi_reg, addr_lo_reg};
  assign bwr_req_beats = {{(JOB_BEATS_W - PTR_W) {1'b0}}, req_beats_reg};

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Beats of accepted jobs are read ahead into a two-entry stage. A drain
  // keeps them going, because the write path needs every beat of a job it
  // has taken.
  assign stage_pop = stage_valid && bwr_data_ready;
  assign rd_en = (owed != 0) &&
      ({1'b0, stage_count} + {1'b0, rd_pending_reg} < 3'd2 + {2'b00, stage_pop});

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg     <= {PTR_W{1'b0}};
      sent_ptr_reg   <= {PTR_W{1'b0}};
      rd_pending_reg <= 1'b0;
      rd_partial_reg <= 1'b0;
    end else begin
      rd_pending_reg <= rd_en;
      rd_partial_reg <= partial_valid_reg && (rd_ptr_reg == partial_ptr_reg);
      if (rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (stage_pop) begin
        sent_ptr_reg <= sent_ptr_reg + 1'b1;
      end
    end
  end

  vmd_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(2),
      .CNT_W(STAGE_CNT_W)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (rd_pending_reg),
      .in_ready (stage_in_ready),
      .in_data  ({rd_partial_reg, buf_rdata}),
      .out_valid(stage_valid),
      .out_ready(bwr_data_ready),
      .out_data (stage_head),
      .count    (stage_count)
  );

  // The last beat of a build holds only the words written
  reg     [STRB_W-1:0] partial_strb;
  integer              b;

  always @(*) begin
    for (b = 0; b < STRB_W; b = b + 1) begin
      partial_strb[b] = (b < 2 * partial_words_reg);
    end
  end

  assign bwr_data_valid = stage_valid;
  assign bwr_data = stage_head[BEAT_W-1:0];
  assign bwr_strb = stage_head[BEAT_W] ? partial_strb : {STRB_W{1'b1}};

  // ==========================================================================
  // Status
  // ==========================================================================

  assign flushed = running_reg && flush_done_reg && !req_valid_reg &&
      (acc_ptr_reg == wr_ptr_reg) && (sent_ptr_reg == wr_ptr_reg);
  assign out_idle = !running_reg && !req_valid_reg && (acc_ptr_reg == wr_ptr_reg) &&
      (sent_ptr_reg == wr_ptr_reg);

endmodule
