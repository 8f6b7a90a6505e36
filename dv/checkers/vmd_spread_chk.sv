// ============================================================================
// vmd_spread_chk.sv : grid stream, job order and bank slots
// ============================================================================

module vmd_spread_chk (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_first,
    job_count,
    job_grid,
    abort,
    done,
    idle,
    gather_valid,
    rd_valid,
    rd_row,
    m_axis_grid_tvalid,
    m_axis_grid_tready,
    m_axis_grid_tdata,
    m_axis_grid_tuser,
    m_axis_grid_tlast,
    evt_stall
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam JOBS = 2;

  input logic clk;
  input logic rst_n;
  input logic job_valid;
  input logic job_ready;
  input logic [ATOM_W-1:0] job_first;
  input logic [ATOM_CNT_W-1:0] job_count;
  input logic [SPREAD_GRID_W-1:0] job_grid;
  input logic abort;
  input logic done;
  input logic idle;
  input logic [NUM_BANKS-1:0] gather_valid;
  input logic [NUM_BANKS-1:0] rd_valid;
  input logic [NUM_BANKS*ROW_W-1:0] rd_row;
  input logic m_axis_grid_tvalid;
  input logic m_axis_grid_tready;
  input logic [BEAT_W-1:0] m_axis_grid_tdata;
  input logic [SPREAD_TUSER_W-1:0] m_axis_grid_tuser;
  input logic m_axis_grid_tlast;
  input logic evt_stall;

  // ==========================================================================
  // Beat decode
  // ==========================================================================

  logic                    transfer;
  logic                    stall;
  logic                    closing;
  logic                    handover;
  logic                    last_transfer;
  logic [SPREAD_IDX_W-1:0] beat_x;
  logic [SPREAD_IDX_W-1:0] beat_y;
  logic [SPREAD_IDX_W-1:0] beat_z;

  assign transfer      = m_axis_grid_tvalid && m_axis_grid_tready;
  assign stall         = m_axis_grid_tvalid && !m_axis_grid_tready;
  assign closing       = m_axis_grid_tuser[SPREAD_TU_ABORT_BIT];
  assign handover      = job_valid && job_ready;
  assign last_transfer = transfer && !closing && m_axis_grid_tlast;
  assign beat_x        = m_axis_grid_tuser[SPREAD_TU_X_LSB+:SPREAD_IDX_W];
  assign beat_y        = m_axis_grid_tuser[SPREAD_TU_Y_LSB+:SPREAD_IDX_W];
  assign beat_z        = m_axis_grid_tuser[SPREAD_TU_Z_LSB+:SPREAD_IDX_W];

  // ==========================================================================
  // Job model
  // ==========================================================================

  // Live jobs in ring order, entry 0 being sent
  int                       live_reg;
  int                       first_reg      [JOBS];
  int                       beats_reg      [JOBS];
  logic [SPREAD_GRID_W-1:0] grid_reg       [JOBS];
  int                       sent_reg;

  // Packet cut by an abort: the beat presented at the abort, then the
  // closing beat when the packet is still open
  logic                     cut_reg;
  logic                     cut_beat_reg;
  logic                     owed_reg;
  int                       cut_beats_reg;
  int                       cut_sent_reg;
  logic [SPREAD_GRID_W-1:0] cut_grid_reg;

  // Indices of the last beat transferred
  logic [ SPREAD_IDX_W-1:0] last_x_reg;
  logic [ SPREAD_IDX_W-1:0] last_y_reg;
  logic [ SPREAD_IDX_W-1:0] last_z_reg;

  // Completions and stall cycles not yet reported
  logic                     done_due_reg;
  logic                     stall_due_reg;

  int                       live_next;
  int                       first_next     [JOBS];
  int                       beats_next     [JOBS];
  logic [SPREAD_GRID_W-1:0] grid_next      [JOBS];
  int                       sent_next;
  logic                     cut_next;
  logic                     cut_beat_next;
  logic                     owed_next;
  int                       cut_beats_next;
  int                       cut_sent_next;
  logic [SPREAD_GRID_W-1:0] cut_grid_next;

  always_comb begin
    live_next      = live_reg;
    first_next     = first_reg;
    beats_next     = beats_reg;
    grid_next      = grid_reg;
    sent_next      = sent_reg;
    cut_next       = cut_reg;
    cut_beat_next  = cut_beat_reg;
    owed_next      = owed_reg;
    cut_beats_next = cut_beats_reg;
    cut_sent_next  = cut_sent_reg;
    cut_grid_next  = cut_grid_reg;

    // Transfer
    if (transfer && closing) begin
      cut_next  = 1'b0;
      owed_next = 1'b0;
    end else if (transfer && cut_reg) begin
      cut_beat_next = 1'b0;
      cut_sent_next = cut_sent_reg + 1;
      if (cut_sent_next == cut_beats_reg) cut_next = 1'b0;
      else owed_next = 1'b1;
    end else if (transfer && live_reg != 0) begin
      sent_next = sent_reg + 1;
      if (sent_next == beats_reg[0]) begin
        live_next     = live_reg - 1;
        first_next[0] = first_reg[1];
        beats_next[0] = beats_reg[1];
        grid_next[0]  = grid_reg[1];
        sent_next     = 0;
      end
    end

    // Handover
    if (handover && live_next < JOBS) begin
      first_next[live_next] = int'(job_first);
      beats_next[live_next] = SPREAD_ORDER * int'(job_count);
      grid_next[live_next]  = job_grid;
      live_next             = live_next + 1;
    end

    // Abort, which also drops a job handed over in its cycle
    if (abort) begin
      if (!cut_next && live_next != 0 && (stall || sent_next != 0)) begin
        cut_next       = 1'b1;
        cut_beat_next  = stall;
        owed_next      = !stall;
        cut_beats_next = beats_next[0];
        cut_sent_next  = sent_next;
        cut_grid_next  = grid_next[0];
      end
      live_next = 0;
      sent_next = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_reg      <= 0;
      sent_reg      <= 0;
      cut_reg       <= 1'b0;
      cut_beat_reg  <= 1'b0;
      owed_reg      <= 1'b0;
      done_due_reg  <= 1'b0;
      stall_due_reg <= 1'b0;
    end else begin
      live_reg      <= live_next;
      first_reg     <= first_next;
      beats_reg     <= beats_next;
      grid_reg      <= grid_next;
      sent_reg      <= sent_next;
      cut_reg       <= cut_next;
      cut_beat_reg  <= cut_beat_next;
      owed_reg      <= owed_next;
      cut_beats_reg <= cut_beats_next;
      cut_sent_reg  <= cut_sent_next;
      cut_grid_reg  <= cut_grid_next;
      done_due_reg  <= done_due_reg + last_transfer - done;
      stall_due_reg <= stall_due_reg + stall - evt_stall;
    end
    if (transfer && !closing) begin
      last_x_reg <= beat_x;
      last_y_reg <= beat_y;
      last_z_reg <= beat_z;
    end
  end

  // ==========================================================================
  // Expected beat
  // ==========================================================================

  // Packet that owns the presented beat
  logic                     owner;
  int                       owner_beats;
  int                       owner_sent;
  logic [SPREAD_GRID_W-1:0] owner_grid;
  int                       size_x;
  int                       size_y;
  int                       size_z;
  logic                     atom_start;
  int                       next_x;

  always_comb begin
    if (cut_reg) begin
      owner       = cut_beat_reg;
      owner_beats = cut_beats_reg;
      owner_sent  = cut_sent_reg;
      owner_grid  = cut_grid_reg;
    end else begin
      owner       = live_reg != 0;
      owner_beats = beats_reg[0];
      owner_sent  = sent_reg;
      owner_grid  = grid_reg[0];
    end
    size_x     = int'(owner_grid[SPREAD_KX_LSB+:SPREAD_K_W]);
    size_y     = int'(owner_grid[SPREAD_KY_LSB+:SPREAD_K_W]);
    size_z     = int'(owner_grid[SPREAD_KZ_LSB+:SPREAD_K_W]);
    atom_start = owner_sent % SPREAD_ORDER == 0;
    next_x     = size_x != 0 ? (int'(last_x_reg) + 1) % size_x : 0;
  end

  // Atom of each bank read, and whether a live job covers it
  logic [NUM_BANKS-1:0] read_in_job;

  always_comb begin
    int atom;
    for (int b = 0; b < NUM_BANKS; b++) begin
      atom           = int'(rd_row[b*ROW_W+:ROW_W]) * NUM_BANKS + b;
      read_in_job[b] = 1'b0;
      for (int j = 0; j < JOBS; j++) begin
        if (j < live_reg && atom >= first_reg[j] &&
            atom < first_reg[j] + beats_reg[j] / SPREAD_ORDER) begin
          read_in_job[b] = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_grid_tvalid);
  a_reset_first :
  assert property (disable iff (1'b0) !rst_n ##1 rst_n |-> !m_axis_grid_tvalid);
  a_flags_known :
  assert property (!$isunknown({m_axis_grid_tvalid, job_ready, done, idle, rd_valid, evt_stall}));
  a_beat_known :
  assert property (m_axis_grid_tvalid |-> !$isunknown(
      {m_axis_grid_tdata, m_axis_grid_tuser, m_axis_grid_tlast}
  ));

  // ==========================================================================
  // Stream rules
  // ==========================================================================

  a_beat_hold :
  assert property (stall |=> m_axis_grid_tvalid && $stable(
      m_axis_grid_tdata
  ) && $stable(
      m_axis_grid_tuser
  ) && $stable(
      m_axis_grid_tlast
  ));

  // ==========================================================================
  // Bank slots
  // ==========================================================================

  a_bank_free :
  assert property ((rd_valid & gather_valid) == '0);

  // Reads stop at an abort and stay inside the held jobs
  a_read_in_job :
  assert property ((rd_valid & ~read_in_job) == '0);

  // ==========================================================================
  // Jobs and packets
  // ==========================================================================

  a_job_room :
  assert property (live_reg == JOBS |-> !job_ready);
  a_job_fields :
  assert property (handover |-> job_count != '0 &&
      int'(job_grid[SPREAD_KX_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]} &&
      int'(job_grid[SPREAD_KY_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]} &&
      int'(job_grid[SPREAD_KZ_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});

  // Every beat but a closing one belongs to the packet being sent, or is
  // the beat that was presented when an abort came
  a_beat_owner :
  assert property (m_axis_grid_tvalid && !closing |-> owner);

  // Four beats per atom, tlast on the last of the job
  a_beat_last :
  assert property (m_axis_grid_tvalid && !closing && owner |->
      m_axis_grid_tlast == (owner_sent + 1 == owner_beats));
  a_beat_index_range :
  assert property (m_axis_grid_tvalid && !closing && owner |->
      int'(beat_x) < size_x && int'(beat_y) < size_y && int'(beat_z) < size_z);
  a_beat_plane :
  assert property (m_axis_grid_tvalid && !closing && owner && !atom_start |->
      int'(beat_x) == next_x && beat_y == last_y_reg && beat_z == last_z_reg);

  // ==========================================================================
  // Abort
  // ==========================================================================

  a_closing_owed :
  assert property (m_axis_grid_tvalid && closing |-> owed_reg);
  a_closing_zero :
  assert property (m_axis_grid_tvalid && closing |-> m_axis_grid_tdata == '0 &&
      m_axis_grid_tuser[SPREAD_INDEX_W-1:0] == '0 && m_axis_grid_tlast);

  // ==========================================================================
  // Completion, idle and stall count
  // ==========================================================================

  // done pulses with the tlast transfer or one cycle later
  a_done_beat :
  assert property (done |-> done_due_reg || last_transfer);
  a_done_late :
  assert property (done_due_reg |-> done);

  a_idle_busy :
  assert property (live_reg != 0 || cut_reg || m_axis_grid_tvalid |-> !idle);

  // evt_stall marks each stall cycle, in that cycle or the next
  a_stall_event :
  assert property (evt_stall |-> stall_due_reg || stall);
  a_stall_late :
  assert property (stall_due_reg |-> evt_stall);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_two_jobs :
  cover property (live_reg == JOBS);
  c_back_to_back :
  cover property (last_transfer ##1 m_axis_grid_tvalid && !closing);
  c_bank_taken :
  cover property (gather_valid != '0 && rd_valid != '0);
  c_long_stall :
  cover property (stall [* 32]);
  c_abort_presented :
  cover property (abort && stall && !closing);
  c_abort_queued :
  cover property (abort && live_reg == JOBS);
  c_abort_between :
  cover property (abort && !cut_reg && live_reg != 0 && sent_reg == 0 && !m_axis_grid_tvalid);
  c_closing_beat :
  cover property (transfer && closing);
  c_cut_at_last :
  cover property (cut_reg && cut_beat_reg && last_transfer);

endmodule
