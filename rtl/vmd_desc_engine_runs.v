// ============================================================================
// vmd_desc_engine_runs.v : list jobs and runs in flight
// ============================================================================

module vmd_desc_engine_runs (
    clk,
    rst_n,
    abort,
    drain,
    drain_end,
    cursor_enable,
    queue_count,
    list_kind,
    list_cause,
    list_addr,
    list_beats,
    list_req_valid,
    list_req_ready,
    list_req_addr,
    list_req_beats,
    list_req_tag,
    run_start,
    run_tag,
    run_pop,
    spread_pop,
    head_index,
    tag_busy,
    tag_issue_done,
    list_offset,
    list_seq,
    inflight,
    issued,
    run_done,
    start_tag,
    older_tag,
    run_index0,
    run_index1,
    run_seq0,
    run_seq1
);

  `include "vmd_defs.vh"

  localparam QCNT_W = 4;
  localparam KIND_W = 4;

  localparam [KIND_W-1:0] KIND_RUN = OP_RUN_PAIRS[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_SPREAD = OP_SPREAD_CHARGES[KIND_W-1:0];
  localparam [LIST_TAG_W-1:0] SEQ_BACK_MAX = {LIST_TAG_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire abort;
  input wire drain;
  input wire drain_end;

  // Queue entry under the list cursor
  input wire cursor_enable;
  input wire [QCNT_W-1:0] queue_count;
  input wire [KIND_W-1:0] list_kind;
  input wire [CAUSE_W-1:0] list_cause;
  input wire [ADDR_W-1:0] list_addr;
  input wire [JOB_BEATS_W-1:0] list_beats;

  output wire list_req_valid;
  input wire list_req_ready;
  output wire [ADDR_W-1:0] list_req_addr;
  output wire [JOB_BEATS_W-1:0] list_req_beats;
  output wire [LIST_TAG_W-1:0] list_req_tag;

  // Run start at the queue head
  input wire run_start;
  input wire run_tag;
  input wire run_pop;
  input wire spread_pop;
  input wire [RING_IDX_W-1:0] head_index;
  input wire [1:0] tag_busy;
  input wire [1:0] tag_issue_done;

  output wire [QCNT_W-1:0] list_offset;
  output wire [LIST_TAG_W-1:0] list_seq;
  output wire [1:0] inflight;
  output wire [1:0] issued;
  output wire [1:0] run_done;
  output wire start_tag;
  output wire older_tag;
  output wire [RING_IDX_W-1:0] run_index0;
  output wire [RING_IDX_W-1:0] run_index1;
  output wire [LIST_TAG_W-1:0] run_seq0;
  output wire [LIST_TAG_W-1:0] run_seq1;

  // ==========================================================================
  // List cursor
  // ==========================================================================

  // Every RUN_PAIRS that the cursor passes takes the next list sequence
  // number, an empty list too. The queue entries behind the cursor therefore
  // hold the numbers list_seq - list_offset up to list_seq - 1, oldest at the
  // head, and a run in flight holds one of the numbers before those.
  //
  // A SPREAD_CHARGES takes a number too. The cursor passes it like an empty
  // list, so that the list of a run behind it is read ahead, or it takes its
  // number when it leaves the head with the cursor held. Spreads can leave
  // the queue while a run still reads its list, so the cursor stops before
  // the number of a run still reading would come round again.
  reg [QCNT_W-1:0] list_offset_reg;
  reg [LIST_TAG_W-1:0] list_seq_reg;
  reg list_valid_reg;
  reg [ADDR_W-1:0] list_addr_reg;
  reg [JOB_BEATS_W-1:0] list_beats_reg;
  reg [LIST_TAG_W-1:0] list_tag_reg;

  wire seq_room;
  wire cursor_spread = (list_kind == KIND_SPREAD);
  wire list_ready_entry = cursor_enable && !list_valid_reg && (list_offset_reg < queue_count) &&
      (list_kind == KIND_RUN || cursor_spread) && (list_cause == CAUSE_NONE) && seq_room;
  wire list_empty = (list_beats == {JOB_BEATS_W{1'b0}}) || cursor_spread;
  wire list_advance = (list_valid_reg && list_req_ready && !drain) ||
      (list_ready_entry && list_empty);
  wire [LIST_TAG_W-1:0] head_seq = list_seq_reg - list_offset_reg;

  // A spread taken at the head leaves the cursor where it is unless the
  // cursor had passed it or passes it in the same cycle
  wire spread_passed = (list_offset_reg != {QCNT_W{1'b0}}) || list_advance;
  wire cursor_pop = run_pop || (spread_pop && spread_passed);
  wire seq_step = list_advance || (spread_pop && !spread_passed);

  // ==========================================================================
  // Runs in flight, by tag
  // ==========================================================================

  reg [1:0] inflight_reg;
  reg [1:0] accepted_reg;
  reg [1:0] issued_reg;
  reg [RING_IDX_W-1:0] run_index_reg[0:1];
  reg [LIST_TAG_W-1:0] run_seq_reg[0:1];
  reg last_tag_reg;
  reg start_tag_reg;

  // A run completes when its last pair issues
  assign run_done = inflight_reg & accepted_reg & ~issued_reg & tag_issue_done & {2{!drain}};

  // Distance back to the number of each run still reading its list
  wire [LIST_TAG_W-1:0] run_back0 = list_seq_reg - run_seq_reg[0];
  wire [LIST_TAG_W-1:0] run_back1 = list_seq_reg - run_seq_reg[1];
  wire run_live0 = inflight_reg[0] && !issued_reg[0];
  wire run_live1 = inflight_reg[1] && !issued_reg[1];
  assign seq_room = !(run_live0 && run_back0 == SEQ_BACK_MAX) &&
      !(run_live1 && run_back1 == SEQ_BACK_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      list_offset_reg <= {QCNT_W{1'b0}};
      list_seq_reg    <= {LIST_TAG_W{1'b0}};
      list_valid_reg  <= 1'b0;
      inflight_reg    <= 2'b00;
      accepted_reg    <= 2'b00;
      issued_reg      <= 2'b00;
      last_tag_reg    <= 1'b0;
      start_tag_reg   <= 1'b0;
    end else begin
      accepted_reg <= accepted_reg | (inflight_reg & tag_busy);
      issued_reg   <= issued_reg | run_done;
      inflight_reg <= inflight_reg & ~(accepted_reg & ~tag_busy);

      // List jobs, in ring order ahead of the runs
      if (list_valid_reg && (list_req_ready || drain)) begin
        list_valid_reg <= 1'b0;
      end
      if (list_ready_entry && !list_empty) begin
        list_valid_reg <= 1'b1;
        list_addr_reg  <= list_addr;
        list_beats_reg <= list_beats;
        list_tag_reg   <= list_seq_reg;
      end
      if (seq_step) begin
        list_seq_reg <= list_seq_reg + 1'b1;
      end
      list_offset_reg <= list_offset_reg + {{(QCNT_W - 1) {1'b0}}, list_advance} -
          {{(QCNT_W - 1) {1'b0}}, cursor_pop};

      if (run_start) begin
        inflight_reg[run_tag]  <= 1'b1;
        accepted_reg[run_tag]  <= 1'b0;
        issued_reg[run_tag]    <= 1'b0;
        run_index_reg[run_tag] <= head_index;
        run_seq_reg[run_tag]   <= head_seq;
        last_tag_reg           <= run_tag;
        start_tag_reg          <= !run_tag;
      end

      if (drain_end) begin
        inflight_reg   <= 2'b00;
        accepted_reg   <= 2'b00;
        issued_reg     <= 2'b00;
        list_valid_reg <= 1'b0;
      end

      if (abort) begin
        start_tag_reg   <= 1'b0;
        list_seq_reg    <= {LIST_TAG_W{1'b0}};
        list_offset_reg <= {QCNT_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign list_req_valid = list_valid_reg;
  assign list_req_addr  = list_addr_reg;
  assign list_req_beats = list_beats_reg;
  assign list_req_tag   = list_tag_reg;

  assign list_offset    = list_offset_reg;
  assign list_seq       = list_seq_reg;
  assign inflight       = inflight_reg;
  assign issued         = issued_reg;
  assign start_tag      = start_tag_reg;
  assign older_tag      = inflight_reg[!last_tag_reg] ? !last_tag_reg : last_tag_reg;
  assign run_index0     = run_index_reg[0];
  assign run_index1     = run_index_reg[1];
  assign run_seq0       = run_seq_reg[0];
  assign run_seq1       = run_seq_reg[1];

endmodule
