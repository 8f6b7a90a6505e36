// ============================================================================
// vmd_desc_engine_errmap.v : failing descriptor of an error report
// ============================================================================

module vmd_desc_engine_errmap (
    dma_err_valid,
    dma_err_write,
    dma_err_client,
    dma_err_tag,
    list_err_valid,
    list_err_cause,
    list_err_tag,
    imp_err_valid,
    imp_err_cause,
    lb_err_valid,
    lb_err_cause,
    err_live,
    running,
    head_starting,
    inflight,
    issued,
    older_tag,
    start_tag,
    list_offset,
    list_seq,
    run_index0,
    run_index1,
    run_seq0,
    run_seq1,
    exec_index,
    head_index,
    err_pending,
    err_rank,
    mark_valid,
    mark_offset,
    new_wins,
    new_at_once,
    new_hold,
    new_cause,
    new_rank,
    new_index,
    new_tag
);

  `include "vmd_defs.vh"

  localparam QCNT_W = 4;
  localparam QPTR_W = 3;
  localparam RANK_W = 3;
  localparam DMA_CLIENT_W = 3;

  localparam [DMA_CLIENT_W-1:0] CLIENT_DESC = 3'd0;
  localparam [DMA_CLIENT_W-1:0] CLIENT_LIST = 3'd1;

  // Error ranks order the descriptors that can fail: the older and the
  // younger run in flight, then the queue head.
  localparam [RANK_W-1:0] RANK_OLDER = 3'd0;
  localparam [RANK_W-1:0] RANK_YOUNGER = 3'd1;
  localparam [RANK_W-1:0] RANK_HEAD = 3'd2;

  input wire dma_err_valid;
  input wire dma_err_write;
  input wire [DMA_CLIENT_W-1:0] dma_err_client;
  input wire [LIST_TAG_W-1:0] dma_err_tag;
  input wire list_err_valid;
  input wire [CAUSE_W-1:0] list_err_cause;
  input wire list_err_tag;
  input wire imp_err_valid;
  input wire [CAUSE_W-1:0] imp_err_cause;
  input wire lb_err_valid;
  input wire [CAUSE_W-1:0] lb_err_cause;
  input wire err_live;
  input wire running;
  input wire head_starting;
  input wire [1:0] inflight;
  input wire [1:0] issued;
  input wire older_tag;
  input wire start_tag;
  input wire [QCNT_W-1:0] list_offset;
  input wire [LIST_TAG_W-1:0] list_seq;
  input wire [RING_IDX_W-1:0] run_index0;
  input wire [RING_IDX_W-1:0] run_index1;
  input wire [LIST_TAG_W-1:0] run_seq0;
  input wire [LIST_TAG_W-1:0] run_seq1;
  input wire [RING_IDX_W-1:0] exec_index;
  input wire [RING_IDX_W-1:0] head_index;
  input wire err_pending;
  input wire [RANK_W-1:0] err_rank;
  output wire mark_valid;
  output wire [QPTR_W-1:0] mark_offset;
  output wire new_wins;
  output wire new_at_once;
  output wire new_hold;
  output reg [CAUSE_W-1:0] new_cause;
  output reg [RANK_W-1:0] new_rank;
  output reg [RING_IDX_W-1:0] new_index;
  output reg new_tag;

  // ==========================================================================
  // Job of a failed list read
  // ==========================================================================

  // The tag is the list sequence number of the job's RUN_PAIRS. It names a
  // run in flight that has not issued everything, or the queue entry that
  // lies queue_back entries before the list cursor.
  wire [LIST_TAG_W-1:0] queue_back = list_seq - dma_err_tag;
  wire [QCNT_W-1:0] queue_pos = list_offset - queue_back;
  wire queue_hit = (queue_back != {LIST_TAG_W{1'b0}}) && (queue_back <= list_offset);
  wire run0_hit = inflight[0] && !issued[0] && (run_seq0 == dma_err_tag);
  wire run1_hit = inflight[1] && !issued[1] && (run_seq1 == dma_err_tag);
  wire head_race = queue_hit && (queue_pos == {QCNT_W{1'b0}}) && head_starting;

  // ==========================================================================
  // Failing descriptor and rank
  // ==========================================================================

  reg dma_hit;
  reg dma_mark;
  reg dma_hold;
  reg [CAUSE_W-1:0] dma_cause;
  reg [RANK_W-1:0] dma_rank;
  reg [RING_IDX_W-1:0] dma_index;
  reg dma_tag;
  reg list_hit;
  reg [RANK_W-1:0] list_rank;
  reg [RING_IDX_W-1:0] list_index;
  reg new_err;
  reg new_list;

  always @(*) begin
    dma_hit   = dma_err_valid && err_live;
    dma_mark  = 1'b0;
    dma_hold  = 1'b0;
    dma_cause = dma_err_write ? CAUSE_AXI_WRITE : CAUSE_AXI_READ;
    dma_rank  = RANK_OLDER;
    dma_index = exec_index;
    dma_tag   = 1'b0;
    if (!dma_err_write && dma_err_client == CLIENT_DESC) begin
      dma_hit = 1'b0;
    end else if (!dma_err_write && dma_err_client == CLIENT_LIST) begin
      dma_index = head_index;
      if (run0_hit || run1_hit) begin
        dma_tag   = run1_hit;
        dma_rank  = (run1_hit == older_tag) ? RANK_OLDER : RANK_YOUNGER;
        dma_index = run1_hit ? run_index1 : run_index0;
      end else if (head_race) begin
        // The head run is being started and will be the younger run in
        // flight if another one is. Its start completes first.
        dma_tag  = start_tag;
        dma_rank = inflight[!start_tag] ? RANK_YOUNGER : RANK_OLDER;
        dma_hold = 1'b1;
      end else if (queue_hit) begin
        dma_rank = RANK_HEAD;
        dma_mark = 1'b1;
      end
    end
  end

  always @(*) begin
    list_hit   = list_err_valid && err_live;
    list_rank  = (list_err_tag == older_tag) ? RANK_OLDER : RANK_YOUNGER;
    list_index = list_err_tag ? run_index1 : run_index0;
    if (!inflight[list_err_tag]) begin
      list_rank  = RANK_OLDER;
      list_index = head_index;
    end
  end

  // A failed list job of a run not yet started marks its queue entry, and
  // the error is raised in ring order when the entry reaches the head. While
  // the engine is stopping, an earlier descriptor has failed already and the
  // error is dropped.
  wire dma_now = dma_hit && !dma_mark;

  // An import stops at its first failing position. Like a store's write
  // error it belongs to the descriptor executing alone.
  wire imp_hit = imp_err_valid && err_live;

  // A list build reports its stop after its last write response, so a
  // write error of the build always comes first.
  wire lb_hit = lb_err_valid && err_live;

  assign mark_valid  = dma_hit && dma_mark && running;
  assign mark_offset = queue_pos[QPTR_W-1:0];

  always @(*) begin
    new_err   = 1'b0;
    new_list  = 1'b0;
    new_cause = dma_cause;
    new_rank  = dma_rank;
    new_index = dma_index;
    new_tag   = dma_tag;
    if (list_hit && (!dma_now || list_rank < dma_rank)) begin
      new_err   = 1'b1;
      new_list  = 1'b1;
      new_cause = list_err_cause;
      new_rank  = list_rank;
      new_index = list_index;
      new_tag   = list_err_tag;
    end else if (dma_now) begin
      new_err = 1'b1;
    end else if (imp_hit) begin
      new_err   = 1'b1;
      new_cause = imp_err_cause;
      new_rank  = RANK_OLDER;
      new_index = exec_index;
      new_tag   = 1'b0;
    end else if (lb_hit) begin
      new_err   = 1'b1;
      new_cause = lb_err_cause;
      new_rank  = RANK_OLDER;
      new_index = exec_index;
      new_tag   = 1'b0;
    end
  end

  assign new_wins = new_err && (!err_pending || new_rank < err_rank);
  assign new_hold = dma_now && dma_hold && !new_list;

  // The oldest descriptor in flight stops at once. A younger failure first
  // lets the older work finish, so that the older work's own errors come
  // first and its effect is complete.
  assign new_at_once = (new_rank == RANK_OLDER) && !new_hold;
endmodule
