// ============================================================================
// vmd_list_builder_chk.sv : list bounds, pair count and exclusive reads
// ============================================================================

module vmd_list_builder_chk #(
    parameter NUM_BANKS = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 drain,
    input logic                 lb_start,
    input logic [         63:0] lb_list_addr,
    input logic [         31:0] lb_capacity,
    input logic                 lb_drain,
    input logic                 lb_done,
    input logic                 lb_err_valid,
    input logic [         31:0] lb_nlists,
    input logic [         31:0] lb_npairs,
    input logic                 bwr_req_valid,
    input logic                 bwr_req_ready,
    input logic [         63:0] bwr_req_addr,
    input logic [         23:0] bwr_req_beats,
    input logic                 bwr_data_valid,
    input logic                 bwr_data_ready,
    input logic [        511:0] bwr_data,
    input logic [         63:0] bwr_strb,
    input logic                 filt_valid,
    input logic [NUM_BANKS-1:0] filt_pass,
    input logic [NUM_BANKS-1:0] bld_rd_valid,
    input logic                 stream_idle,
    input logic                 sched_idle,
    input logic                 imp_idle,
    input logic                 aload_req_valid,
    input logic                 aload_req_ready,
    input logic                 aload_done,
    input logic                 tload_req_valid,
    input logic                 tload_req_ready,
    input logic                 tload_done,
    input logic                 yload_req_valid,
    input logic                 yload_req_ready,
    input logic                 yload_done
);

  localparam BEAT_BYTES = 64;
  localparam WORDS = 32;
  localparam HEADER_CLASS = 2'd3;
  localparam JOB_Q = 64;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  // List area of the current build, in bytes, one bit wider than an address
  logic   [64:0] list_lo;
  logic   [64:0] list_hi;

  // Write jobs accepted and the beat due within the head job
  logic   [63:0] job_addr_q    [JOB_Q];
  logic   [23:0] job_beats_q   [JOB_Q];
  int            job_wr;
  int            job_rd;
  logic   [23:0] job_pos;

  // Entries passed by the filter, words and headers written
  longint        passed;
  longint        words;
  longint        headers;

  // Loads accepted and not finished
  logic          aload_open;
  logic          tload_open;
  logic          yload_open;

  logic          quiet;
  logic          req_fire;
  logic          beat_fire;
  logic   [64:0] beat_addr;
  int            beat_lo;
  int            beat_hi;
  int            beat_words;
  int            beat_headers;
  logic          beat_pairs_ok;
  int            pass_count;

  assign quiet     = drain || lb_drain;
  assign req_fire  = bwr_req_valid && bwr_req_ready && !quiet;
  assign beat_fire = bwr_data_valid && bwr_data_ready && !quiet;
  assign beat_addr = {1'b0, job_addr_q[job_rd%JOB_Q]} + 65'(job_pos) * BEAT_BYTES;

  // Strobed byte span, strobed words and header words of the beat
  always_comb begin
    beat_lo       = BEAT_BYTES;
    beat_hi       = -1;
    beat_words    = 0;
    beat_headers  = 0;
    beat_pairs_ok = 1'b1;
    for (int b = BEAT_BYTES - 1; b >= 0; b--) begin
      if (bwr_strb[b]) beat_lo = b;
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (bwr_strb[b]) beat_hi = b;
    end
    for (int w = 0; w < WORDS; w++) begin
      if (bwr_strb[2*w] != bwr_strb[2*w+1]) beat_pairs_ok = 1'b0;
      if (bwr_strb[2*w]) begin
        beat_words = beat_words + 1;
        if (bwr_data[16*w+14+:2] == HEADER_CLASS) beat_headers = beat_headers + 1;
      end
    end
    pass_count = 0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (filt_pass[lane]) pass_count = pass_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr  <= 0;
      job_rd  <= 0;
      job_pos <= '0;
      passed  <= 0;
      words   <= 0;
      headers <= 0;
    end else if (lb_start) begin
      list_lo <= {1'b0, lb_list_addr};
      list_hi <= {1'b0, lb_list_addr} + 65'(lb_capacity) * 2;
      job_wr  <= 0;
      job_rd  <= 0;
      job_pos <= '0;
      passed  <= 0;
      words   <= 0;
      headers <= 0;
    end else if (quiet) begin
      job_wr  <= 0;
      job_rd  <= 0;
      job_pos <= '0;
    end else begin
      if (req_fire && bwr_req_beats != 24'd0) begin
        job_addr_q[job_wr%JOB_Q]  <= bwr_req_addr;
        job_beats_q[job_wr%JOB_Q] <= bwr_req_beats;
        job_wr                    <= job_wr + 1;
      end
      if (beat_fire && job_wr != job_rd) begin
        words   <= words + beat_words;
        headers <= headers + beat_headers;
        if (job_pos + 24'd1 == job_beats_q[job_rd%JOB_Q]) begin
          job_pos <= '0;
          job_rd  <= job_rd + 1;
        end else begin
          job_pos <= job_pos + 24'd1;
        end
      end
      if (filt_valid) passed <= passed + pass_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      aload_open <= 1'b0;
      tload_open <= 1'b0;
      yload_open <= 1'b0;
    end else begin
      if (aload_req_valid && aload_req_ready) aload_open <= 1'b1;
      else if (aload_done) aload_open <= 1'b0;
      if (tload_req_valid && tload_req_ready) tload_open <= 1'b1;
      else if (tload_done) tload_open <= 1'b0;
      if (yload_req_valid && yload_req_ready) yload_open <= 1'b1;
      else if (yload_done) yload_open <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Written list
  // ==========================================================================

  // Every strobed byte lies inside the list area, and words are written
  // whole.
  a_beat_in_job :
  assert property (beat_fire |-> job_wr != job_rd);
  a_beat_below_capacity :
  assert property (beat_fire && bwr_strb != '0 |-> beat_addr + 65'(beat_hi) < list_hi);
  a_beat_above_base :
  assert property (beat_fire && bwr_strb != '0 |-> beat_addr + 65'(beat_lo) >= list_lo);
  a_beat_whole_words :
  assert property (beat_fire |-> beat_pairs_ok);

  // Every entry passed by the filter is written once: at completion the
  // entries written, words less two per list, match the passed lanes and
  // the reported counts. A stop writes no more than were passed.
  a_done_pairs :
  assert property (lb_done |-> words - 2 * headers == passed && longint'(lb_npairs) == passed &&
      longint'(lb_nlists) == headers);
  a_stop_pairs :
  assert property (lb_err_valid |-> words - 2 * headers <= passed);

  // ==========================================================================
  // Exclusive atom store reads
  // ==========================================================================

  // Chunk reads only while no run, load or import is active
  a_read_alone :
  assert property (bld_rd_valid != '0 |-> stream_idle && sched_idle && imp_idle && !aload_open &&
      !tload_open && !yload_open);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_done_many_lists :
  cover property (lb_done && headers > 1);
  c_stop_after_writes :
  cover property (lb_err_valid && words != 0);
  c_partial_beat :
  cover property (beat_fire && bwr_strb != '0 && !bwr_strb[BEAT_BYTES-1]);

endmodule
