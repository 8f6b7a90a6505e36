// ============================================================================
// vmd_gather_sched_window_chk.sv : assertions for one scheduler window
// ============================================================================

module vmd_gather_sched_window_chk #(
    parameter NUM_BANKS = 8
) (
    clk,
    rst_n,
    drain,
    fifo_count,
    fifo_head,
    fifo_pop,
    count_reg,
    room_reg,
    valid_reg,
    entry_reg,
    onehot_reg,
    first_i,
    head_bank,
    eligible,
    granted,
    accept,
    accepted,
    accept_bank,
    bank_grant,
    accept_is_i,
    accept_tag,
    accept_entry,
    resv_held_reg,
    resv_grant,
    tag_open_reg,
    last_seen_reg,
    open_count_reg,
    first_tag_reg,
    itot_pop,
    issue_valid,
    issue_meta,
    bubble,
    bubble_tag,
    list_end
);

  `include "vmd_defs.vh"

  localparam OPEN_W = $clog2(ITOT_DEPTH + 1);
  localparam BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic [JFIFO_CNT_W-1:0] fifo_count;
  input logic [WINDOW*ENT_W-1:0] fifo_head;
  input logic [POP_W-1:0] fifo_pop;
  input logic [POP_W-1:0] count_reg;
  input logic [WINDOW:0] room_reg;
  input logic [WINDOW-1:0] valid_reg;
  input logic [WINDOW*ENT_W-1:0] entry_reg;
  input logic [WINDOW*NUM_BANKS-1:0] onehot_reg;
  input logic [WINDOW-1:0] first_i;
  input logic [NUM_BANKS-1:0] head_bank;
  input logic [WINDOW-1:0] eligible;
  input logic [WINDOW-1:0] granted;
  input logic [WINDOW-1:0] accept;
  input logic accepted;
  input logic [NUM_BANKS-1:0] accept_bank;
  input logic [NUM_BANKS-1:0] bank_grant;
  input logic accept_is_i;
  input logic accept_tag;
  input logic [ENT_W-1:0] accept_entry;
  input logic resv_held_reg;
  input logic resv_grant;
  input logic [1:0] tag_open_reg;
  input logic [1:0] last_seen_reg;
  input logic [OPEN_W-1:0] open_count_reg;
  input logic first_tag_reg;
  input logic itot_pop;
  input logic issue_valid;
  input logic [META_W-1:0] issue_meta;
  input logic bubble;
  input logic bubble_tag;
  input logic list_end;

  logic [WINDOW-1:0] thermometer;
  logic              pair;

  assign thermometer = WINDOW'((1 << count_reg) - 1);
  assign pair        = accepted && !accept_is_i;

  // ==========================================================================
  // List order
  // ==========================================================================
  // The stream as taken from the FIFO: each list is its i entry and then its
  // j entries, the last one marked, with list tags alternating. The first
  // list after reset or drain may take either tag.
  logic             expect_i_reg;
  logic             ltag_reg;
  logic             ltag_free_reg;
  logic             expect_i_next;
  logic             ltag_next;
  logic             ltag_free_next;
  logic             stream_ok;
  logic [ENT_W-1:0] pop_entry;

  always_comb begin
    stream_ok      = 1'b1;
    expect_i_next  = expect_i_reg;
    ltag_next      = ltag_reg;
    ltag_free_next = ltag_free_reg;
    for (int k = 0; k < WINDOW; k++) begin
      pop_entry = fifo_head[k*ENT_W+:ENT_W];
      if (k < int'(fifo_pop)) begin
        if (ltag_free_next) ltag_next = pop_entry[ENT_LTAG_BIT];
        if (pop_entry[ENT_LTAG_BIT] != ltag_next || pop_entry[ENT_IS_I_BIT] != expect_i_next) begin
          stream_ok = 1'b0;
        end
        ltag_free_next = 1'b0;
        if (expect_i_next) begin
          if (pop_entry[ENT_LAST_BIT]) stream_ok = 1'b0;
          expect_i_next = 1'b0;
        end else if (pop_entry[ENT_LAST_BIT]) begin
          expect_i_next = 1'b1;
          ltag_next     = !ltag_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      expect_i_reg  <= 1'b1;
      ltag_reg      <= 1'b0;
      ltag_free_reg <= 1'b1;
    end else begin
      expect_i_reg  <= expect_i_next;
      ltag_reg      <= ltag_next;
      ltag_free_reg <= ltag_free_next;
    end
  end

  // Entries ahead of the first unissued i belong to open lists, and from
  // that i on the window holds whole lists in stream order
  logic             order_ok;
  logic             seen_i;
  logic             list_tag;
  logic             list_last;
  logic [      1:0] early_last;
  logic [ENT_W-1:0] slot_entry;

  always_comb begin
    order_ok   = 1'b1;
    seen_i     = 1'b0;
    list_tag   = 1'b0;
    list_last  = 1'b0;
    early_last = 2'b00;
    for (int s = 0; s < WINDOW; s++) begin
      slot_entry = entry_reg[s*ENT_W+:ENT_W];
      if (valid_reg[s]) begin
        if (!seen_i && !slot_entry[ENT_IS_I_BIT]) begin
          if (!tag_open_reg[slot_entry[ENT_LTAG_BIT]]) order_ok = 1'b0;
          if (slot_entry[ENT_LAST_BIT]) early_last[slot_entry[ENT_LTAG_BIT]] = 1'b1;
        end else if (slot_entry[ENT_IS_I_BIT]) begin
          if (slot_entry[ENT_LAST_BIT]) order_ok = 1'b0;
          if (seen_i && (!list_last || slot_entry[ENT_LTAG_BIT] == list_tag)) order_ok = 1'b0;
          seen_i    = 1'b1;
          list_tag  = slot_entry[ENT_LTAG_BIT];
          list_last = 1'b0;
        end else begin
          if (list_last || slot_entry[ENT_LTAG_BIT] != list_tag) order_ok = 1'b0;
          if (slot_entry[ENT_LAST_BIT]) list_last = 1'b1;
        end
      end
    end
    if (seen_i) begin
      if (expect_i_reg != list_last || ltag_reg != (list_last ? !list_tag : list_tag)) begin
        order_ok = 1'b0;
      end
    end else if (!expect_i_reg) begin
      if (!tag_open_reg[ltag_reg] || last_seen_reg[ltag_reg] || early_last[ltag_reg]) begin
        order_ok = 1'b0;
      end
    end

    // Nothing is taken between a reset or drain and the first list
    if (ltag_free_reg && (!expect_i_reg || valid_reg != '0)) order_ok = 1'b0;
  end

  // Lists closed here whose i totals have not left the pipeline
  logic [OPEN_W:0] closed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_reg <= '0;
    end else begin
      closed_reg <= closed_reg + (OPEN_W + 1)'(issue_valid && issue_meta[META_LIST_END_BIT]) -
          (OPEN_W + 1)'(itot_pop);
    end
  end

  // Bank decode of every valid entry
  logic onehot_ok;

  always_comb begin
    onehot_ok = 1'b1;
    for (int s = 0; s < WINDOW; s++) begin
      if (valid_reg[s] && onehot_reg[s*NUM_BANKS+:NUM_BANKS] !=
          {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << entry_reg[s*ENT_W+ENT_ATOM_LSB+:BANK_IDX_W]) begin
        onehot_ok = 1'b0;
      end
    end
  end

  // Reset
  a_reset_no_pop :
  assert property (@(posedge clk) !rst_n |-> fifo_pop == 0);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Window and refill
  a_known :
  assert property (!$isunknown(
      {count_reg, valid_reg, fifo_pop, accepted, issue_valid, tag_open_reg}
  ));
  a_count_range :
  assert property (int'(count_reg) <= WINDOW);
  a_valid_dense :
  assert property (valid_reg == thermometer);
  a_pop_held :
  assert property (int'(fifo_pop) <= int'(fifo_count));
  a_pop_room :
  assert property (int'(fifo_pop) + int'(count_reg) <= WINDOW);
  a_room_count :
  assert property ($onehot(room_reg) && room_reg[WINDOW-int'(count_reg)]);
  a_pop_fill :
  assert property (drain || int'(fifo_pop) == ((int'(fifo_count) < WINDOW - int'(count_reg)) ?
      int'(fifo_count) : WINDOW - int'(count_reg)));
  a_pop_drain :
  assert property (drain |-> fifo_pop == 0);
  a_drain_empties :
  assert property (drain |=> count_reg == 0);

  // One issue, the oldest granted entry
  a_one_accept :
  assert property ($onehot0(accept));
  a_accept_eligible :
  assert property ((accept & ~eligible) == 0);
  a_accept_granted :
  assert property (accepted |-> $onehot(accept_bank) && (accept_bank & bank_grant) != 0);
  a_accept_oldest :
  assert property ((granted & (accept - 1'b1)) == 0);
  a_eligible_valid :
  assert property ((eligible & ~valid_reg) == 0);
  a_no_issue_in_drain :
  assert property (drain |-> !accepted);
  a_one_issue :
  assert property (!(accepted && bubble));

  // Lists: an i read opens its tag with a credit and room for its total, a
  // pair needs its list open, and the list end closes it exactly once
  a_open_limit :
  assert property (int'(open_count_reg) <= ITOT_DEPTH);
  a_open_counted :
  assert property ($countones(tag_open_reg) <= int'(open_count_reg));
  a_i_credit :
  assert property (accepted && accept_is_i |-> resv_held_reg);
  a_i_tag_closed :
  assert property (accepted && accept_is_i |-> !tag_open_reg[accept_tag]);
  a_i_total_room :
  assert property (accepted && accept_is_i |-> int'(open_count_reg) < ITOT_DEPTH);
  a_i_no_end :
  assert property (accepted && accept_is_i |-> !list_end);
  a_pair_open :
  assert property (pair |-> tag_open_reg[accept_tag]);
  a_open_until_end :
  assert property (tag_open_reg[0] && !(pair && list_end && !accept_tag) && !(bubble && !bubble_tag)
                   |=> tag_open_reg[0]);
  a_open_until_end_1 :
  assert property (tag_open_reg[1] && !(pair && list_end && accept_tag) && !(bubble && bubble_tag)
                   |=> tag_open_reg[1]);
  a_end_closes :
  assert property (pair && list_end |=> !tag_open_reg[$past(accept_tag)]);
  a_pop_needs_total :
  assert property (itot_pop |-> open_count_reg != 0);
  a_stream_order :
  assert property (stream_ok);
  a_list_order :
  assert property (order_ok);
  a_last_open :
  assert property ((last_seen_reg & ~tag_open_reg) == 2'b00);
  a_open_total :
  assert property (int'(open_count_reg) == int'(tag_open_reg[0]) + int'(tag_open_reg[1]) + int'(closed_reg));
  a_resv_single :
  assert property (resv_grant |-> !resv_held_reg);
  a_held_has_i :
  assert property (resv_held_reg |-> first_i != 0);
  a_onehot_decoded :
  assert property (onehot_ok);

  // The eligible oldest entry is slot 0, and it stays so until it is taken
  a_head_first :
  assert property (head_bank != 0 && !drain |-> eligible[0]);
  a_head_oldest :
  assert property (eligible != 0 |-> eligible[0]);
  a_head_stays :
  assert property (head_bank != 0 && !accept[0] && !drain |=> drain || (head_bank == $past(
      head_bank
  ) && entry_reg[ENT_W-1:0] == $past(
      entry_reg[ENT_W-1:0]
  )));

  // Bubbles: only in a drain, for an open list, oldest first
  a_bubble_drain :
  assert property (bubble |-> drain && tag_open_reg[bubble_tag]);
  a_bubble_oldest :
  assert property (bubble && tag_open_reg == 2'b11 |-> bubble_tag == first_tag_reg);
  a_bubble_meta :
  assert property (bubble |-> issue_meta[META_BUBBLE_BIT] && issue_meta[META_LIST_END_BIT]);
  a_issue_meta :
  assert property (accepted |-> !issue_meta[META_BUBBLE_BIT]);

  // Coverage
  c_two_open :
  cover property (tag_open_reg == 2'b11);
  c_end_not_last :
  cover property (pair && list_end && !accept_entry[ENT_LAST_BIT]);
  c_full_window :
  cover property (int'(count_reg) == WINDOW);
  c_total_limit :
  cover property (int'(open_count_reg) == ITOT_DEPTH && valid_reg[0]);
  c_two_bubbles :
  cover property (bubble ##1 bubble);

endmodule
