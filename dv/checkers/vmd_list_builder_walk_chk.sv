// ============================================================================
// vmd_list_builder_walk_chk.sv : assertions for the list builder walker
// ============================================================================

module vmd_list_builder_walk_chk (
    clk,
    rst_n,
    drain,
    start,
    brd_req_valid,
    brd_req_ready,
    brd_req_addr,
    brd_req_beats,
    brd_valid,
    brd_ready,
    brd_data,
    brd_err,
    row_valid,
    row_ready,
    row_data,
    row_err,
    bld_rd_valid,
    ck_valid,
    ck_tag,
    walk_err_valid,
    walk_err_cause,
    walk_idle,
    pending_beats,
    table_ok,
    sinking
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic start;
  input logic brd_req_valid;
  input logic brd_req_ready;
  input logic [ADDR_W-1:0] brd_req_addr;
  input logic [JOB_BEATS_W-1:0] brd_req_beats;
  input logic brd_valid;
  input logic brd_ready;
  input logic [BEAT_W-1:0] brd_data;
  input logic brd_err;
  input logic row_valid;
  input logic row_ready;
  input logic [BEAT_W-1:0] row_data;
  input logic row_err;
  input logic [NUM_BANKS-1:0] bld_rd_valid;
  input logic ck_valid;
  input logic [LB_TAG_W-1:0] ck_tag;
  input logic walk_err_valid;
  input logic [CAUSE_W-1:0] walk_err_cause;
  input logic walk_idle;
  input logic [JOB_BEATS_W-1:0] pending_beats;
  input logic table_ok;
  input logic sinking;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  logic [ADDR_W+JOB_BEATS_W-1:0] req_job;
  logic walking;
  logic ended;
  logic failed;

  assign req_job = {brd_req_addr, brd_req_beats};

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      walking <= 1'b0;
      ended   <= 1'b0;
      failed  <= 1'b0;
    end else begin
      if (start && walk_idle) begin
        walking <= 1'b1;
        ended   <= 1'b0;
        failed  <= 1'b0;
      end
      if (ck_valid && ck_tag[LB_TAG_END_BIT]) begin
        ended   <= 1'b1;
        walking <= 1'b0;
      end
      if (walk_err_valid) begin
        failed <= 1'b1;
      end
      if (walk_idle && !start) begin
        walking <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset, start and drain
  // ==========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !brd_req_valid && !brd_ready && !row_valid && bld_rd_valid == 0 && !ck_valid && !walk_err_valid);
  a_flags_known :
  assert property (!$isunknown(
      {brd_req_valid, brd_ready, row_valid, bld_rd_valid, ck_valid, walk_err_valid, walk_idle}
  ));

  a_start_idle :
  assert property (start |-> walk_idle);
  a_drain_quiet :
  assert property (drain |->
      !brd_req_valid && !brd_ready && !row_valid && bld_rd_valid == 0 && !ck_valid && !walk_err_valid);
  a_drain_idle :
  assert property (drain |=> walk_idle);
  a_idle_quiet :
  assert property (walk_idle |-> !brd_req_valid && !brd_ready && !row_valid && bld_rd_valid == 0 && !ck_valid);

  // ==========================================================================
  // Read jobs and rows
  // ==========================================================================

  a_req_hold :
  assert property (brd_req_valid && !brd_req_ready |=> brd_req_valid || drain);
  a_req_stable :
  assert property (brd_req_valid && !brd_req_ready ##1 brd_req_valid |-> $stable(req_job));
  a_req_shape :
  assert property (brd_req_valid |-> brd_req_beats != 0 && brd_req_addr[BEAT_BYTES_LOG2-1:0] == 0);

  // Only beats of accepted jobs arrive, and the walker drops none but while
  // it sinks the beats after a table failure.
  a_beat_requested :
  assert property (brd_valid && brd_ready |-> pending_beats != 0);

  // Rows pass through unchanged, after the whole table, and move only with
  // the packer.
  a_row_beat :
  assert property (row_valid |-> brd_valid && row_data == brd_data && row_err == brd_err);
  a_row_ready :
  assert property (row_valid |-> brd_ready == row_ready);
  a_row_after_table :
  assert property (row_valid |-> table_ok && !sinking);

  // ==========================================================================
  // Errors
  // ==========================================================================

  a_err_pulse :
  assert property (walk_err_valid |=> !walk_err_valid);
  a_err_cause :
  assert property (walk_err_valid |-> walk_err_cause == CAUSE_INDEX || walk_err_cause == CAUSE_AXI_READ);
  a_err_before_chunks :
  assert property (walk_err_valid |-> !ck_valid && walking && !table_ok);
  a_no_chunk_after_fail :
  assert property (failed |-> !ck_valid && !row_valid);
  a_nothing_after_end :
  assert property (ended |-> !ck_valid);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_err_index :
  cover property (walk_err_valid && walk_err_cause == CAUSE_INDEX);
  c_err_axi :
  cover property (walk_err_valid && walk_err_cause == CAUSE_AXI_READ);
  c_sink_beat :
  cover property (sinking && brd_valid && brd_ready);
  c_row_stall :
  cover property (row_valid && !row_ready);
  c_drain_busy :
  cover property (drain && !walk_idle);

endmodule
