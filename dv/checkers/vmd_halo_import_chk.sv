// ============================================================================
// vmd_halo_import_chk.sv : assertions for the halo import unit
// ============================================================================

module vmd_halo_import_chk (
    clk,
    rst_n,
    drain,
    start,
    count,
    atom_count,
    idx_req_valid,
    idx_req_ready,
    idx_req_addr,
    idx_req_beats,
    idx_valid,
    idx_ready,
    rec_req_valid,
    rec_req_ready,
    rec_req_addr,
    rec_req_beats,
    rec_valid,
    rec_ready,
    add_valid,
    add_ready,
    add_con,
    done,
    err_valid,
    err_cause,
    idle,
    idx_space,
    ibuf_landed,
    ibuf_read,
    ibeat_pop,
    stage_push,
    stage_in_ready,
    word_valid,
    rec_head_valid
);

  `include "vmd_defs.vh"

  localparam IBUF_BEATS = 32;
  localparam BLOCK_BEATS = SLOT_BEATS;
  localparam RECS_PER_IDX = IDX_WORDS_PER_BEAT / FRECS_PER_BEAT;

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic start;
  input logic [IMPORT_COUNT_W-1:0] count;
  input logic [ATOM_CNT_W-1:0] atom_count;
  input logic idx_req_valid;
  input logic idx_req_ready;
  input logic [ADDR_W-1:0] idx_req_addr;
  input logic [JOB_BEATS_W-1:0] idx_req_beats;
  input logic idx_valid;
  input logic idx_ready;
  input logic rec_req_valid;
  input logic rec_req_ready;
  input logic [ADDR_W-1:0] rec_req_addr;
  input logic [JOB_BEATS_W-1:0] rec_req_beats;
  input logic rec_valid;
  input logic rec_ready;
  input logic add_valid;
  input logic add_ready;
  input logic [CON_W-1:0] add_con;
  input logic done;
  input logic err_valid;
  input logic [CAUSE_W-1:0] err_cause;
  input logic idle;
  input logic [5:0] idx_space;
  input logic [5:0] ibuf_landed;
  input logic ibuf_read;
  input logic ibeat_pop;
  input logic stage_push;
  input logic stage_in_ready;
  input logic word_valid;
  input logic rec_head_valid;

  // ==========================================================================
  // Shadow counts
  // ==========================================================================

  logic idx_accept;
  logic rec_accept;
  logic idx_take;
  logic rec_take;
  logic add_fire;
  logic [ADDR_W+JOB_BEATS_W-1:0] idx_job;
  logic [ADDR_W+JOB_BEATS_W-1:0] rec_job;
  int idx_beats;
  int rec_beats;
  int idx_off;
  int rec_off;

  // Counted here from the ports, apart from the unit's own counters
  int job_count;
  int idx_total;
  int rec_total;
  int idx_accepted;
  int rec_accepted;
  int idx_in_flight;
  int rec_in_flight;
  int idx_held;
  int adds_taken;
  int atom_limit;
  int idx_reserved;
  logic stopped;

  assign idx_accept   = idx_req_valid && idx_req_ready;
  assign rec_accept   = rec_req_valid && rec_req_ready;
  assign idx_take     = idx_valid && idx_ready;
  assign rec_take     = rec_valid && rec_ready;
  assign add_fire     = add_valid && add_ready;
  assign idx_job      = {idx_req_addr, idx_req_beats};
  assign rec_job      = {rec_req_addr, rec_req_beats};
  assign idx_beats    = int'(idx_req_beats);
  assign rec_beats    = int'(rec_req_beats);
  assign idx_off      = int'(idx_req_addr[BEAT_BYTES_LOG2+:4]);
  assign rec_off      = int'(rec_req_addr[BEAT_BYTES_LOG2+:4]);
  assign idx_reserved = idx_in_flight + idx_held + (idx_req_valid ? idx_beats : 0);

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      job_count     <= 0;
      idx_total     <= 0;
      rec_total     <= 0;
      idx_accepted  <= 0;
      rec_accepted  <= 0;
      idx_in_flight <= 0;
      rec_in_flight <= 0;
      idx_held      <= 0;
      adds_taken    <= 0;
      atom_limit    <= 0;
      stopped       <= 1'b0;
    end else begin
      if (start && idle) begin
        job_count    <= int'(count);
        atom_limit   <= int'(atom_count);
        idx_total    <= (int'(count) + IDX_WORDS_PER_BEAT - 1) / IDX_WORDS_PER_BEAT;
        rec_total    <= (int'(count) + FRECS_PER_BEAT - 1) / FRECS_PER_BEAT;
        idx_accepted <= 0;
        rec_accepted <= 0;
        adds_taken   <= 0;
      end else begin
        if (idx_accept) idx_accepted <= idx_accepted + idx_beats;
        if (rec_accept) rec_accepted <= rec_accepted + rec_beats;
        if (add_fire) adds_taken <= adds_taken + 1;
      end
      idx_in_flight <= idx_in_flight + (idx_accept ? idx_beats : 0) - int'(idx_take);
      rec_in_flight <= rec_in_flight + (rec_accept ? rec_beats : 0) - int'(rec_take);
      idx_held      <= idx_held + int'(idx_take) - int'(ibeat_pop);
      if (err_valid) stopped <= 1'b1;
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
      !idx_req_valid && !idx_ready && !rec_req_valid && !rec_ready && !add_valid && !done &&
      !err_valid);
  a_flags_known :
  assert property (!$isunknown(
      {idx_req_valid, idx_ready, rec_req_valid, rec_ready, add_valid, done, err_valid, idle}
  ));

  a_start_idle :
  assert property (start |-> idle);
  a_start_count :
  assert property (start |-> count != 0 && int'(count) <= IMPORT_COUNT_MAX);
  a_drain_idle :
  assert property (drain |=> idle);
  a_idle_quiet :
  assert property (idle |-> !idx_req_valid && !rec_req_valid && !add_valid && !err_valid);

  // ==========================================================================
  // Read jobs
  // ==========================================================================

  a_idx_req_hold :
  assert property (idx_req_valid && !idx_req_ready |=> idx_req_valid || drain);
  a_idx_req_stable :
  assert property (idx_req_valid && !idx_req_ready ##1 idx_req_valid |-> $stable(idx_job));
  a_rec_req_hold :
  assert property (rec_req_valid && !rec_req_ready |=> rec_req_valid || drain);
  a_rec_req_stable :
  assert property (rec_req_valid && !rec_req_ready ##1 rec_req_valid |-> $stable(rec_job));

  // At most 16 beats, 64-byte aligned, within one 1 KB block
  a_idx_job_shape :
  assert property (idx_req_valid |->
      idx_beats >= 1 && idx_off + idx_beats <= BLOCK_BEATS &&
      idx_req_addr[BEAT_BYTES_LOG2-1:0] == 0);
  a_rec_job_shape :
  assert property (rec_req_valid |->
      rec_beats >= 1 && rec_off + rec_beats <= BLOCK_BEATS &&
      rec_req_addr[BEAT_BYTES_LOG2-1:0] == 0);

  // Jobs read no beat past the list or the records
  a_idx_job_total :
  assert property (idx_req_valid |-> idx_accepted + idx_beats <= idx_total);
  a_rec_job_total :
  assert property (rec_req_valid |-> rec_accepted + rec_beats <= rec_total);

  // A record job only covers positions of accepted index jobs.
  a_rec_behind_idx :
  assert property (rec_req_valid |-> rec_accepted + rec_beats <= RECS_PER_IDX * idx_accepted);

  // ==========================================================================
  // Index buffer
  // ==========================================================================

  // Beats requested or presented and not landed, and beats not yet walked,
  // fit the buffer.
  a_idx_reserved :
  assert property (idx_reserved <= IBUF_BEATS);
  a_idx_space :
  assert property (disable iff (!rst_n || drain) int'(idx_space) == IBUF_BEATS - idx_reserved);
  a_idx_beat_reserved :
  assert property (idx_take |-> idx_in_flight != 0);
  a_rec_beat_requested :
  assert property (rec_take |-> rec_in_flight != 0);

  a_landed_range :
  assert property (int'(ibuf_landed) <= IBUF_BEATS);
  a_read_landed :
  assert property (ibuf_read |-> ibuf_landed != 0);
  a_stage_room :
  assert property (stage_push |-> stage_in_ready);

  // ==========================================================================
  // Adds and completion
  // ==========================================================================

  a_add_hold :
  assert property (add_valid && !add_ready |=> add_valid || drain);
  a_add_stable :
  assert property (add_valid && !add_ready ##1 add_valid |-> $stable(add_con));
  a_add_count :
  assert property (add_valid |-> adds_taken < job_count);
  a_add_atom :
  assert property (add_valid |-> int'(add_con[CON_ATOM_LSB+:ATOM_W]) < atom_limit);

  a_done_pulse :
  assert property (done |=> !done);
  a_err_pulse :
  assert property (err_valid |=> !err_valid);
  a_done_err_apart :
  assert property (!(done && err_valid));
  a_done_all_adds :
  assert property (done |-> idle && adds_taken == job_count && !add_valid);
  a_err_cause :
  assert property (err_valid |->
      err_cause == CAUSE_AXI_READ || err_cause == CAUSE_LIST_FORMAT || err_cause == CAUSE_INDEX);
  a_err_after_adds :
  assert property (err_valid |-> !add_valid && !idle);

  // Stopped until the drain: no add, no completion and never idle
  a_stopped_quiet :
  assert property (stopped |-> !add_valid && !done && !err_valid && !idle);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_add_stream :
  cover property (add_fire [* 32]);
  c_add_stall :
  cover property (add_valid && !add_ready ##1 add_fire);
  c_err_axi :
  cover property (err_valid && err_cause == CAUSE_AXI_READ);
  c_err_format :
  cover property (err_valid && err_cause == CAUSE_LIST_FORMAT);
  c_err_index :
  cover property (err_valid && err_cause == CAUSE_INDEX);
  c_idx_full_job :
  cover property (idx_accept && idx_beats == BLOCK_BEATS);
  c_idx_buffer_full :
  cover property (idx_reserved == IBUF_BEATS);
  c_rec_short_job :
  cover property (rec_accept && rec_off + rec_beats < BLOCK_BEATS && rec_accepted + rec_beats < rec_total);
  c_word_waits_record :
  cover property (word_valid && !rec_head_valid);
  c_drain_busy :
  cover property (drain && !idle);

endmodule
