// ============================================================================
// vmd_spread_read.v : spread atom reads, window and reorder buffer
// ============================================================================

module vmd_spread_read (
    clk,
    rst_n,
    abort,
    atom_valid,
    atom_ready,
    atom_index,
    atom_last,
    atom_job,
    gather_valid,
    rd_valid,
    rd_row,
    bank_rec,
    head_valid,
    head_pop,
    head_pos,
    head_charge,
    head_last,
    head_job,
    empty
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam WINDOW_IDX_W = $clog2(SPREAD_WINDOW);
  localparam COUNT_W = WINDOW_IDX_W + 1;
  localparam GROUPS = NUM_BANKS / SPREAD_WINDOW;
  localparam GROUP_W = BANK_IDX_W - WINDOW_IDX_W;
  localparam HIGH_W = GROUP_W + ROW_W;
  localparam POS_ALL_W = 3 * POS_W;
  localparam KEEP_W = POS_ALL_W + CHARGE_W;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  // Lint flags this name because it matches a C library function, which
  // is harmless.
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */

  // Atoms in order
  input wire atom_valid;
  output wire atom_ready;
  input wire [ATOM_W-1:0] atom_index;
  input wire atom_last;
  input wire atom_job;

  // Bank reads
  input wire [NUM_BANKS-1:0] gather_valid;
  output wire [NUM_BANKS-1:0] rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] rd_row;
  // The type field and the spare bits of a record are not spread.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_BANKS*REC_W-1:0] bank_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // Oldest atom
  output wire head_valid;
  input wire head_pop;
  output wire [POS_ALL_W-1:0] head_pos;
  output wire [CHARGE_W-1:0] head_charge;
  output wire head_last;
  output wire head_job;
  output wire empty;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Slot s holds an atom a with a mod SPREAD_WINDOW = s, so the atoms of the
  // window always lie in distinct banks, also across two jobs.
  reg     [    NUM_BANKS-1:0] request_reg;
  wire    [    NUM_BANKS-1:0] request_new;
  reg     [SPREAD_WINDOW-1:0] flight_reg;
  reg     [SPREAD_WINDOW-1:0] full_reg;
  reg     [SPREAD_WINDOW-1:0] last_reg;
  reg     [SPREAD_WINDOW-1:0] job_reg;
  reg     [       HIGH_W-1:0] high_reg                               [0:SPREAD_WINDOW-1];
  reg     [ WINDOW_IDX_W-1:0] link_reg                               [0:SPREAD_WINDOW-1];
  reg     [       KEEP_W-1:0] record_reg                             [0:SPREAD_WINDOW-1];
  reg     [ WINDOW_IDX_W-1:0] head_reg;
  reg     [ WINDOW_IDX_W-1:0] tail_reg;
  reg     [      COUNT_W-1:0] count_reg;

  reg     [SPREAD_WINDOW-1:0] waiting;
  reg     [SPREAD_WINDOW-1:0] granted;
  reg     [SPREAD_WINDOW-1:0] popped;
  wire    [SPREAD_WINDOW-1:0] free;
  wire    [       KEEP_W-1:0] head_record;
  wire    [      COUNT_W-1:0] count_kept;
  wire                        take;
  integer                     k;
  integer                     n;

  // ==========================================================================
  // Atom decode
  // ==========================================================================

  // In the small build the top index bits are always zero, because the engine
  // keeps every range below the store's capacity.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       ATOM_W-1:0] atom = atom_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ WINDOW_IDX_W-1:0] atom_slot = atom[WINDOW_IDX_W-1:0];
  wire    [       HIGH_W-1:0] atom_high = atom[WINDOW_IDX_W+:HIGH_W];

  assign free       = ~(waiting | flight_reg | full_reg);
  assign atom_ready = free[atom_slot];
  assign take       = atom_valid && atom_ready;

  // ==========================================================================
  // Bank requests
  // ==========================================================================

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam integer SLOT = b % SPREAD_WINDOW;
      localparam integer GROUP = b / SPREAD_WINDOW;

      wire lands_here;
      if (GROUPS > 1) begin : g_group
        assign lands_here = (atom_high[GROUP_W-1:0] == GROUP[GROUP_W-1:0]);
      end else begin : g_single
        assign lands_here = 1'b1;
      end

      assign request_new[b] = take && (atom_slot == SLOT[WINDOW_IDX_W-1:0]) && lands_here;

      // The registered request yields to the scheduler's grant, and nothing
      // else lies between that grant and the bank.
      assign rd_valid[b] = request_reg[b] && !gather_valid[b];
      assign rd_row[b*ROW_W+:ROW_W] = high_reg[SLOT][GROUP_W+:ROW_W];
    end
  endgenerate

  always @(*) begin
    waiting = {SPREAD_WINDOW{1'b0}};
    granted = {SPREAD_WINDOW{1'b0}};
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      waiting[k%SPREAD_WINDOW] = waiting[k%SPREAD_WINDOW] || request_reg[k];
      granted[k%SPREAD_WINDOW] = granted[k%SPREAD_WINDOW] || rd_valid[k];
    end
  end

  // A read issued in an abort cycle lands with no slot waiting for it.
  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= {NUM_BANKS{1'b0}};
    end else if (abort) begin
      request_reg <= {NUM_BANKS{1'b0}};
    end else begin
      request_reg <= (request_reg & gather_valid) | request_new;
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================

  always @(*) begin
    popped = {SPREAD_WINDOW{1'b0}};
    popped[head_reg] = head_pop;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {SPREAD_WINDOW{1'b0}};
      full_reg   <= {SPREAD_WINDOW{1'b0}};
    end else if (abort) begin
      flight_reg <= {SPREAD_WINDOW{1'b0}};
      full_reg   <= {SPREAD_WINDOW{1'b0}};
    end else begin
      flight_reg <= granted;
      full_reg   <= (full_reg & ~popped) | flight_reg;
    end
  end

  // Record of each slot's bank, the cycle after its read
  wire [SPREAD_WINDOW*REC_W-1:0] slot_rec;

  genvar s;
  generate
    for (s = 0; s < SPREAD_WINDOW; s = s + 1) begin : g_slot
      localparam [WINDOW_IDX_W-1:0] SLOT = s;

      if (GROUPS > 1) begin : g_pick
        wire [BANK_IDX_W-1:0] bank = {high_reg[s][GROUP_W-1:0], SLOT};
        assign slot_rec[s*REC_W+:REC_W] = bank_rec[bank*REC_W+:REC_W];
      end else begin : g_fixed
        assign slot_rec[s*REC_W+:REC_W] = bank_rec[s*REC_W+:REC_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (n = 0; n < SPREAD_WINDOW; n = n + 1) begin
      if (take && atom_slot == n[WINDOW_IDX_W-1:0]) begin
        high_reg[n] <= atom_high;
        last_reg[n] <= atom_last;
        job_reg[n]  <= atom_job;
      end
      if (flight_reg[n]) begin
        record_reg[n] <= {
          slot_rec[n*REC_W+REC_CHARGE_LSB+:CHARGE_W],
          slot_rec[n*REC_W+REC_Z_LSB+:POS_W],
          slot_rec[n*REC_W+REC_Y_LSB+:POS_W],
          slot_rec[n*REC_W+REC_X_LSB+:POS_W]
        };
      end
    end
  end

  // ==========================================================================
  // Delivery order
  // ==========================================================================

  // Each slot links to the slot of the atom after it, which differs from the
  // next slot only where a job ends. The last atom has no link yet, so the
  // head stays put when the window empties.
  assign count_kept = count_reg - {{(COUNT_W - 1) {1'b0}}, head_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {WINDOW_IDX_W{1'b0}};
      tail_reg  <= {WINDOW_IDX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else if (abort) begin
      head_reg  <= {WINDOW_IDX_W{1'b0}};
      tail_reg  <= {WINDOW_IDX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_kept + {{(COUNT_W - 1) {1'b0}}, take};
      if (take) begin
        tail_reg <= atom_slot;
      end
      if (count_kept != {COUNT_W{1'b0}}) begin
        if (head_pop) begin
          head_reg <= link_reg[head_reg];
        end
      end else if (take) begin
        head_reg <= atom_slot;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      link_reg[tail_reg] <= atom_slot;
    end
  end

  assign head_record = record_reg[head_reg];
  assign head_valid  = full_reg[head_reg];
  assign head_pos    = head_record[0+:POS_ALL_W];
  assign head_charge = head_record[POS_ALL_W+:CHARGE_W];
  assign head_last   = last_reg[head_reg];
  assign head_job    = job_reg[head_reg];
  assign empty       = (count_reg == {COUNT_W{1'b0}});

endmodule
