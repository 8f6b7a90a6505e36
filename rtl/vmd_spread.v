// ============================================================================
// vmd_spread.v : charge-spreading unit with job queue and beats
// ============================================================================

module vmd_spread (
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
    bank_rec,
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
  localparam PLANE_W = 2;
  localparam POS_ALL_W = 3 * POS_W;
  localparam integer LAST_PLANE_INDEX = SPREAD_ORDER - 1;
  localparam [PLANE_W-1:0] LAST_PLANE = LAST_PLANE_INDEX[PLANE_W-1:0];
  localparam [ATOM_CNT_W-1:0] ONE_LEFT = 1;

  input wire clk;
  input wire rst_n;

  // Jobs from the engine
  input wire job_valid;
  output wire job_ready;
  input wire [ATOM_W-1:0] job_first;
  input wire [ATOM_CNT_W-1:0] job_count;
  input wire [SPREAD_GRID_W-1:0] job_grid;
  // Lint flags this name because it matches a C library function, which
  // is harmless.
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  output wire done;
  output wire idle;

  // Atom store
  input wire [NUM_BANKS-1:0] gather_valid;
  output wire [NUM_BANKS-1:0] rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] rd_row;
  input wire [NUM_BANKS*REC_W-1:0] bank_rec;

  // Grid stream
  output wire m_axis_grid_tvalid;
  input wire m_axis_grid_tready;
  output wire [BEAT_W-1:0] m_axis_grid_tdata;
  output wire [SPREAD_TUSER_W-1:0] m_axis_grid_tuser;
  output wire m_axis_grid_tlast;
  output wire evt_stall;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Job queue
  reg  [        ATOM_W-1:0] next_atom_reg                           [0:JOBS-1];
  reg  [    ATOM_CNT_W-1:0] left_reg                                [0:JOBS-1];
  reg  [ SPREAD_GRID_W-1:0] grid_reg                                [0:JOBS-1];
  reg  [          JOBS-1:0] held_reg;
  reg  [          JOBS-1:0] held_next;
  reg  [          JOBS-1:0] unread_reg;
  reg  [          JOBS-1:0] unread_next;
  reg                       take_ptr_reg;
  reg                       read_ptr_reg;
  reg                       release_ptr_reg;
  reg                       job_ready_reg;

  // Reader
  wire                      atom_valid;
  wire                      atom_ready;
  wire                      atom_last;
  wire                      atom_take;
  wire [        ATOM_W-1:0] atom_index;
  wire                      head_valid;
  wire                      head_pop;
  wire [     POS_ALL_W-1:0] head_pos;
  wire [      CHARGE_W-1:0] head_charge;
  wire                      head_last;
  wire                      head_job;
  wire                      read_empty;

  // Beats
  reg  [       PLANE_W-1:0] plane_reg;
  wire                      beat_valid;
  wire                      beat_take;
  wire                      beat_last;
  wire [ SPREAD_GRID_W-1:0] beat_grid;
  wire                      advance;
  wire                      calc_valid;
  wire [        BEAT_W-1:0] calc_data;
  wire [SPREAD_INDEX_W-1:0] calc_index;
  wire                      calc_last;
  wire                      calc_busy;

  // Output
  wire                      out_done;
  wire                      out_draining;
  wire                      out_empty;

  wire                      job_take = job_valid && job_ready;
  wire                      release_job = out_done && !out_draining;

  // ==========================================================================
  // Job queue
  // ==========================================================================

  // A job is held from its handover until its tlast beat is transferred. The
  // reader walks the job at the read pointer, and the release pointer follows
  // the output.
  assign atom_valid = unread_reg[read_ptr_reg];
  assign atom_index = next_atom_reg[read_ptr_reg];
  assign atom_last  = (left_reg[read_ptr_reg] == ONE_LEFT);
  assign atom_take  = atom_valid && atom_ready;

  always @(*) begin
    held_next   = held_reg;
    unread_next = unread_reg;
    // An abort also drops a job handed over in its cycle.
    if (abort) begin
      held_next   = {JOBS{1'b0}};
      unread_next = {JOBS{1'b0}};
    end else begin
      if (job_take) begin
        held_next[take_ptr_reg]   = 1'b1;
        unread_next[take_ptr_reg] = 1'b1;
      end
      if (atom_take && atom_last) begin
        unread_next[read_ptr_reg] = 1'b0;
      end
      if (release_job) begin
        held_next[release_ptr_reg] = 1'b0;
      end
    end
  end

  // No job is taken while an abort drains, so that no beat can pass the
  // closing beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= {JOBS{1'b0}};
      unread_reg      <= {JOBS{1'b0}};
      take_ptr_reg    <= 1'b0;
      read_ptr_reg    <= 1'b0;
      release_ptr_reg <= 1'b0;
      job_ready_reg   <= 1'b0;
    end else begin
      held_reg      <= held_next;
      unread_reg    <= unread_next;
      job_ready_reg <= !abort && !out_draining && (held_next != {JOBS{1'b1}});
      if (abort) begin
        take_ptr_reg    <= 1'b0;
        read_ptr_reg    <= 1'b0;
        release_ptr_reg <= 1'b0;
      end else begin
        if (job_take) begin
          take_ptr_reg <= !take_ptr_reg;
        end
        if (atom_take && atom_last) begin
          read_ptr_reg <= !read_ptr_reg;
        end
        if (release_job) begin
          release_ptr_reg <= !release_ptr_reg;
        end
      end
    end
  end

  genvar j;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_job
      always @(posedge clk) begin
        if (job_take && take_ptr_reg == j) begin
          next_atom_reg[j] <= job_first;
          left_reg[j]      <= job_count;
          grid_reg[j]      <= job_grid;
        end else if (atom_take && read_ptr_reg == j) begin
          next_atom_reg[j] <= next_atom_reg[j] + 1'b1;
          left_reg[j]      <= left_reg[j] - 1'b1;
        end
      end
    end
  endgenerate

  assign job_ready = rst_n && job_ready_reg;

  // ==========================================================================
  // Reader
  // ==========================================================================

  vmd_spread_read #(
      .NUM_BANKS(NUM_BANKS)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .atom_valid  (atom_valid),
      .atom_ready  (atom_ready),
      .atom_index  (atom_index),
      .atom_last   (atom_last),
      .atom_job    (read_ptr_reg),
      .gather_valid(gather_valid),
      .rd_valid    (rd_valid),
      .rd_row      (rd_row),
      .bank_rec    (bank_rec),
      .head_valid  (head_valid),
      .head_pop    (head_pop),
      .head_pos    (head_pos),
      .head_charge (head_charge),
      .head_last   (head_last),
      .head_job    (head_job),
      .empty       (read_empty)
  );

  // ==========================================================================
  // Beat sequence
  // ==========================================================================

  assign beat_valid = head_valid && !abort;
  assign beat_take  = advance && beat_valid;
  assign beat_last  = head_last && (plane_reg == LAST_PLANE);
  assign beat_grid  = grid_reg[head_job];
  assign head_pop   = beat_take && (plane_reg == LAST_PLANE);

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_reg <= {PLANE_W{1'b0}};
    end else if (abort) begin
      plane_reg <= {PLANE_W{1'b0}};
    end else if (beat_take) begin
      plane_reg <= plane_reg + 1'b1;
    end
  end

  vmd_spread_calc u_calc (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .flush    (abort),
      .in_valid (beat_valid),
      .in_pos   (head_pos),
      .in_charge(head_charge),
      .in_plane (plane_reg),
      .in_grid  (beat_grid),
      .in_last  (beat_last),
      .out_valid(calc_valid),
      .out_data (calc_data),
      .out_index(calc_index),
      .out_last (calc_last),
      .busy     (calc_busy)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  vmd_spread_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .advance           (advance),
      .in_valid          (calc_valid),
      .in_data           (calc_data),
      .in_index          (calc_index),
      .in_last           (calc_last),
      .m_axis_grid_tvalid(m_axis_grid_tvalid),
      .m_axis_grid_tready(m_axis_grid_tready),
      .m_axis_grid_tdata (m_axis_grid_tdata),
      .m_axis_grid_tuser (m_axis_grid_tuser),
      .m_axis_grid_tlast (m_axis_grid_tlast),
      .done              (out_done),
      .draining          (out_draining),
      .empty             (out_empty),
      .evt_stall         (evt_stall)
  );

  assign done = out_done;
  assign idle = (held_reg == {JOBS{1'b0}}) && read_empty && !calc_busy && out_empty;

endmodule
