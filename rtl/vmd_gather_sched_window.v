// ============================================================================
// vmd_gather_sched_window.v : lookahead window and open lists of one pipeline
// ============================================================================

module vmd_gather_sched_window (
    clk,
    rst_n,
    drain,
    fifo_count,
    fifo_head,
    fifo_pop,
    req_bank,
    head_bank,
    bank_grant,
    accept_bank,
    accept_row,
    accept_is_i,
    resv_bank,
    resv_grant,
    itot_pop,
    issue_valid,
    issue_meta,
    window_empty,
    lists_open,
    stall_bank,
    stall_credit
);

  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam COUNT_W = POP_W;
  localparam OPEN_W = $clog2(ITOT_DEPTH + 1);
  localparam [COUNT_W-1:0] WINDOW_SIZE = WINDOW;
  localparam [OPEN_W-1:0] OPEN_LIMIT = ITOT_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire drain;

  // j FIFO head
  input wire [JFIFO_CNT_W-1:0] fifo_count;
  input wire [WINDOW*ENT_W-1:0] fifo_head;
  output wire [POP_W-1:0] fifo_pop;

  // Allocator
  output reg [NUM_BANKS-1:0] req_bank;
  output wire [NUM_BANKS-1:0] head_bank;
  input wire [NUM_BANKS-1:0] bank_grant;
  output reg [NUM_BANKS-1:0] accept_bank;
  output wire [ROW_W-1:0] accept_row;
  output wire accept_is_i;

  // Credits and i totals
  output reg [NUM_BANKS-1:0] resv_bank;
  input wire resv_grant;
  input wire itot_pop;

  // Issue and status
  output wire issue_valid;
  output reg [META_W-1:0] issue_meta;
  output wire window_empty;
  output wire lists_open;
  output wire stall_bank;
  output wire stall_credit;

  // ==========================================================================
  // State
  // ==========================================================================
  reg     [          WINDOW-1:0] valid_reg;
  reg     [          WINDOW-1:0] valid_next;
  reg     [    WINDOW*ENT_W-1:0] entry_reg;
  reg     [    WINDOW*ENT_W-1:0] entry_next;
  reg     [WINDOW*NUM_BANKS-1:0] onehot_reg;
  reg     [WINDOW*NUM_BANKS-1:0] onehot_next;
  reg     [         COUNT_W-1:0] count_reg;
  reg     [         COUNT_W-1:0] count_next;

  // Per list tag: open, last entry seen, run tag and i atom of the open list
  reg     [                 1:0] tag_open_reg;
  reg     [                 1:0] tag_open_next;
  reg     [                 1:0] last_seen_reg;
  reg     [                 1:0] last_seen_next;
  reg     [                 1:0] list_run_reg;
  reg     [                 1:0] list_run_next;
  reg     [        2*ATOM_W-1:0] list_atom_reg;
  reg     [        2*ATOM_W-1:0] list_atom_next;
  reg                            first_tag_reg;
  reg                            first_tag_next;
  reg     [          OPEN_W-1:0] open_count_reg;
  reg     [          OPEN_W-1:0] open_count_next;
  reg                            resv_held_reg;
  reg                            resv_held_next;

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  reg     [          WINDOW-1:0] slot_is_i;
  reg     [          WINDOW-1:0] slot_last;
  reg     [          WINDOW-1:0] slot_tag;
  reg     [          WINDOW-1:0] open_member;
  reg     [          WINDOW-1:0] first_i;
  reg                            i_seen;
  integer                        s;

  // Entries ahead of the first unissued i belong to lists whose i has issued.
  always @(*) begin
    i_seen = 1'b0;
    for (s = 0; s < WINDOW; s = s + 1) begin
      slot_is_i[s]   = entry_reg[s*ENT_W+ENT_IS_I_BIT];
      slot_last[s]   = entry_reg[s*ENT_W+ENT_LAST_BIT];
      slot_tag[s]    = entry_reg[s*ENT_W+ENT_LTAG_BIT];
      open_member[s] = valid_reg[s] && !slot_is_i[s] && !i_seen;
      first_i[s]     = valid_reg[s] && slot_is_i[s] && !i_seen;
      i_seen         = i_seen || (valid_reg[s] && slot_is_i[s]);
    end
  end

  // ==========================================================================
  // Eligibility and requests
  // ==========================================================================
  // Requests leave out drain, which comes from far away. A drain masks the
  // grants taken instead, and the bank stops its credit pointer.
  wire first_i_tag = |(first_i & slot_tag);
  wire i_ready = resv_held_reg && (open_count_reg < OPEN_LIMIT) && !tag_open_reg[first_i_tag];
  wire [WINDOW-1:0] ready = open_member | (first_i & {WINDOW{i_ready}});
  wire [WINDOW-1:0] eligible = ready & {WINDOW{!drain}};

  always @(*) begin
    req_bank  = {NUM_BANKS{1'b0}};
    resv_bank = {NUM_BANKS{1'b0}};
    for (s = 0; s < WINDOW; s = s + 1) begin
      if (ready[s]) begin
        req_bank = req_bank | onehot_reg[s*NUM_BANKS+:NUM_BANKS];
      end
      if (first_i[s] && !resv_held_reg) begin
        resv_bank = resv_bank | onehot_reg[s*NUM_BANKS+:NUM_BANKS];
      end
    end
  end

  // The oldest ready entry is always slot 0, and it requests first.
  assign head_bank = ready[0] ? onehot_reg[0+:NUM_BANKS] : {NUM_BANKS{1'b0}};

  // ==========================================================================
  // Accept the oldest granted entry
  // ==========================================================================
  reg  [WINDOW-1:0] granted;
  reg  [ ENT_W-1:0] accept_entry;
  reg  [WINDOW-1:0] shift;

  // The slots that move down are those at and above the accepted one, that
  // is at and above any granted one, so the move needs no priority pick.
  wire [WINDOW-1:0] accept = shift & ~{shift[WINDOW-2:0], 1'b0};
  wire              accepted = shift[WINDOW-1];

  always @(*) begin
    for (s = 0; s < WINDOW; s = s + 1) begin
      granted[s] = eligible[s] && |(onehot_reg[s*NUM_BANKS+:NUM_BANKS] & bank_grant);
    end
  end

  always @(*) begin
    accept_entry = {ENT_W{1'b0}};
    accept_bank  = {NUM_BANKS{1'b0}};
    for (s = 0; s < WINDOW; s = s + 1) begin
      if (accept[s]) begin
        accept_entry = accept_entry | entry_reg[s*ENT_W+:ENT_W];
        accept_bank  = accept_bank | onehot_reg[s*NUM_BANKS+:NUM_BANKS];
      end
    end
  end

  always @(*) begin
    shift[0] = granted[0];
    for (s = 1; s < WINDOW; s = s + 1) begin
      shift[s] = shift[s-1] || granted[s];
    end
  end

  wire accept_tag = accept_entry[ENT_LTAG_BIT];

  assign accept_is_i = accept_entry[ENT_IS_I_BIT];
  assign accept_row  = accept_entry[ENT_ATOM_LSB+BANK_IDX_W+:ROW_W];

  // ==========================================================================
  // List end
  // ==========================================================================
  // A pair ends its list when no other entry of the list is left in the
  // window and the list's final entry has entered it. Issue is out of order,
  // so this need not be the entry that carries ENT_LAST_BIT.
  wire [WINDOW-1:0] member_tag0 = open_member & ~slot_tag;
  wire [WINDOW-1:0] member_tag1 = open_member & slot_tag;
  wire [       1:0] last_in;
  reg  [WINDOW-1:0] ends_list;
  reg  [WINDOW-1:0] others;

  assign last_in[0] = last_seen_reg[0] || |(member_tag0 & slot_last);
  assign last_in[1] = last_seen_reg[1] || |(member_tag1 & slot_last);

  always @(*) begin
    for (s = 0; s < WINDOW; s = s + 1) begin
      others = (slot_tag[s] ? member_tag1 : member_tag0) & ~({{(WINDOW - 1) {1'b0}}, 1'b1} << s);
      ends_list[s] = open_member[s] && last_in[slot_tag[s]] && (others == {WINDOW{1'b0}});
    end
  end

  wire list_end = |(accept & ends_list);

  // ==========================================================================
  // Drain bubbles
  // ==========================================================================
  wire bubble = drain && (tag_open_reg != 2'b00);
  wire bubble_tag = tag_open_reg[first_tag_reg] ? first_tag_reg : !first_tag_reg;

  // ==========================================================================
  // Issue record
  // ==========================================================================
  assign issue_valid = accepted || bubble;

  always @(*) begin
    issue_meta = {META_W{1'b0}};
    if (bubble) begin
      issue_meta[ENT_ATOM_LSB+:ATOM_W] = list_atom_reg[bubble_tag*ATOM_W+:ATOM_W];
      issue_meta[META_LIST_END_BIT]    = 1'b1;
      issue_meta[ENT_LTAG_BIT]         = bubble_tag;
      issue_meta[ENT_RTAG_BIT]         = list_run_reg[bubble_tag];
      issue_meta[META_BUBBLE_BIT]      = 1'b1;
    end else begin
      issue_meta[ENT_W-1:0]         = accept_entry;
      issue_meta[META_LIST_END_BIT] = list_end;
    end
  end

  // ==========================================================================
  // Refill
  // ==========================================================================
  // The pop count uses only the count at the start of the cycle, so that it
  // reaches the streamer early. A slot freed by this cycle's issue is filled
  // in the next cycle. Nothing is taken while in reset.
  // The free places are also held one-hot in a register that feeds nothing
  // else, so that the pop is a few gates from the streamer's FIFO count and
  // from a register of low fan-out. A binary copy would share its low bit
  // with the count and be merged into it.
  reg     [   WINDOW:0] room_reg;
  reg     [   WINDOW:0] room_next;
  reg     [COUNT_W-1:0] room;
  reg                   fifo_short;
  integer               r;

  always @(*) begin
    room       = {COUNT_W{1'b0}};
    fifo_short = 1'b0;
    for (r = 0; r <= WINDOW; r = r + 1) begin
      if (room_reg[r]) begin
        room       = room | r[COUNT_W-1:0];
        fifo_short = fifo_short | (fifo_count < r[JFIFO_CNT_W-1:0]);
      end
    end
  end

  wire [COUNT_W-1:0] pop = (drain || !rst_n) ? {COUNT_W{1'b0}} :
      (fifo_short ? fifo_count[COUNT_W-1:0] : room);
  wire [COUNT_W-1:0] count_after = count_reg - {{(COUNT_W - 1) {1'b0}}, accepted};

  reg [NUM_BANKS-1:0] head_onehot[0:WINDOW-1];
  reg [COUNT_W-1:0] fill_keep, fill_shift;
  reg [ENT_W-1:0] keep_entry, move_entry;
  reg [NUM_BANKS-1:0] keep_onehot, move_onehot;
  reg keep_valid, move_valid;

  assign fifo_pop = pop;

  always @(*) begin
    for (s = 0; s < WINDOW; s = s + 1) begin
      head_onehot[s] = {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << fifo_head[s*ENT_W+ENT_ATOM_LSB+:BANK_IDX_W];
    end
  end

  // Each slot is formed for no issue below it (keep) and for an issue at or
  // below it (move) from registered state and the pop, and the shift only
  // picks one of the two.
  always @(*) begin
    for (s = 0; s < WINDOW; s = s + 1) begin
      fill_keep  = s[COUNT_W-1:0] - count_reg;
      fill_shift = fill_keep + 1'b1;

      // Slot kept, or filled after the entries held
      if (s[COUNT_W-1:0] < count_reg) begin
        keep_entry  = entry_reg[s*ENT_W+:ENT_W];
        keep_onehot = onehot_reg[s*NUM_BANKS+:NUM_BANKS];
        keep_valid  = valid_reg[s];
      end else begin
        keep_entry  = fifo_head[fill_keep[POP_W-2:0]*ENT_W+:ENT_W];
        keep_onehot = head_onehot[fill_keep[POP_W-2:0]];
        keep_valid  = fill_keep < pop;
      end

      // Next slot moved down, or filled one place earlier
      if (s < WINDOW - 1 && s[COUNT_W-1:0] + 1'b1 < count_reg) begin
        move_entry  = entry_reg[(s+1)*ENT_W+:ENT_W];
        move_onehot = onehot_reg[(s+1)*NUM_BANKS+:NUM_BANKS];
        move_valid  = valid_reg[s+1];
      end else begin
        move_entry  = fifo_head[fill_shift[POP_W-2:0]*ENT_W+:ENT_W];
        move_onehot = head_onehot[fill_shift[POP_W-2:0]];
        move_valid  = fill_shift < pop;
      end

      entry_next[s*ENT_W+:ENT_W]          = shift[s] ? move_entry : keep_entry;
      onehot_next[s*NUM_BANKS+:NUM_BANKS] = shift[s] ? move_onehot : keep_onehot;
      valid_next[s]                       = (shift[s] ? move_valid : keep_valid) && !drain;
    end
    count_next = drain ? {COUNT_W{1'b0}} : count_after + pop;
    room_next  = {{WINDOW{1'b0}}, 1'b1} << (WINDOW_SIZE - count_next);
  end

  // ==========================================================================
  // Lists, credit reservation and i-total count
  // ==========================================================================
  wire i_issue = accepted && accept_is_i;

  always @(*) begin
    tag_open_next  = tag_open_reg;
    last_seen_next = last_seen_reg;
    list_run_next  = list_run_reg;
    list_atom_next = list_atom_reg;
    first_tag_next = first_tag_reg;
    if (bubble) begin
      tag_open_next[bubble_tag]  = 1'b0;
      last_seen_next[bubble_tag] = 1'b0;
      first_tag_next             = !bubble_tag;
    end else if (i_issue) begin
      tag_open_next[accept_tag]                 = 1'b1;
      last_seen_next[accept_tag]                = 1'b0;
      list_run_next[accept_tag]                 = accept_entry[ENT_RTAG_BIT];
      list_atom_next[accept_tag*ATOM_W+:ATOM_W] = accept_entry[ENT_ATOM_LSB+:ATOM_W];
      if (tag_open_reg == 2'b00) begin
        first_tag_next = accept_tag;
      end
    end else if (accepted && list_end) begin
      tag_open_next[accept_tag]  = 1'b0;
      last_seen_next[accept_tag] = 1'b0;
      first_tag_next             = !accept_tag;
    end else if (accepted && accept_entry[ENT_LAST_BIT]) begin
      last_seen_next[accept_tag] = 1'b1;
    end
  end

  always @(*) begin
    open_count_next = open_count_reg;
    if (i_issue && !itot_pop) begin
      open_count_next = open_count_reg + 1'b1;
    end else if (!i_issue && itot_pop) begin
      open_count_next = open_count_reg - 1'b1;
    end
    resv_held_next = !drain && (resv_held_reg || resv_grant) && !i_issue;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {WINDOW{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      room_reg       <= {1'b1, {WINDOW{1'b0}}};
      tag_open_reg   <= 2'b00;
      last_seen_reg  <= 2'b00;
      first_tag_reg  <= 1'b0;
      open_count_reg <= {OPEN_W{1'b0}};
      resv_held_reg  <= 1'b0;
    end else begin
      valid_reg      <= valid_next;
      count_reg      <= count_next;
      room_reg       <= room_next;
      tag_open_reg   <= tag_open_next;
      last_seen_reg  <= last_seen_next;
      first_tag_reg  <= first_tag_next;
      open_count_reg <= open_count_next;
      resv_held_reg  <= resv_held_next;
    end
  end

  // Entry data is qualified by the valid bits and the open tags
  always @(posedge clk) begin
    entry_reg     <= entry_next;
    onehot_reg    <= onehot_next;
    list_run_reg  <= list_run_next;
    list_atom_reg <= list_atom_next;
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign window_empty = (count_reg == {COUNT_W{1'b0}});
  assign lists_open   = (tag_open_reg != 2'b00);
  assign stall_bank   = (eligible != {WINDOW{1'b0}}) && !accepted;
  assign stall_credit = valid_reg[0] && slot_is_i[0] && !resv_held_reg && !drain;

endmodule
