// ============================================================================
// vmd_gather_sched_fv.sv : proof harness for the gather scheduler
// ============================================================================

`ifndef FV_PIPES
`define FV_PIPES 2
`endif

module vmd_gather_sched_fv (
    clk,
    rst_n,
    fifo_count,
    fifo_head,
    run_accept,
    tag_written,
    tag_stream_done,
    credit_return,
    itot_pop,
    drain
);

  parameter NUM_PIPES = `FV_PIPES;
  parameter NUM_BANKS = 4;

  `include "vmd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_PIPES*JFIFO_CNT_W-1:0] fifo_count;
  input logic [NUM_PIPES*WINDOW*ENT_W-1:0] fifo_head;
  input logic [1:0] run_accept;
  input logic [63:0] tag_written;
  input logic [1:0] tag_stream_done;
  input logic [NUM_BANKS-1:0] credit_return;
  input logic [NUM_PIPES-1:0] itot_pop;
  input logic drain;

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam COUNT_W = 4;
  localparam WAIT_W = $clog2(NUM_PIPES + 1) + 1;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [     NUM_PIPES*POP_W-1:0] fifo_pop;
  logic [           NUM_BANKS-1:0] gather_valid;
  logic [     NUM_BANKS*ROW_W-1:0] gather_row;
  logic [NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe;
  logic [           NUM_PIPES-1:0] issue_valid;
  logic [    NUM_PIPES*META_W-1:0] issue_meta;
  logic                            sched_idle;
  logic [                     1:0] tag_busy;
  logic [                     1:0] tag_issue_done;
  logic [           NUM_PIPES-1:0] evt_issue;
  logic [           NUM_PIPES-1:0] evt_stall_bank;
  logic [           NUM_PIPES-1:0] evt_stall_empty;
  logic [           NUM_PIPES-1:0] evt_stall_credit;

  vmd_gather_sched #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_count      (fifo_count),
      .fifo_head       (fifo_head),
      .fifo_pop        (fifo_pop),
      .run_accept      (run_accept),
      .tag_written     (tag_written),
      .tag_stream_done (tag_stream_done),
      .gather_valid    (gather_valid),
      .gather_row      (gather_row),
      .gather_pipe     (gather_pipe),
      .issue_valid     (issue_valid),
      .issue_meta      (issue_meta),
      .credit_return   (credit_return),
      .itot_pop        (itot_pop),
      .drain           (drain),
      .sched_idle      (sched_idle),
      .tag_busy        (tag_busy),
      .tag_issue_done  (tag_issue_done),
      .evt_issue       (evt_issue),
      .evt_stall_bank  (evt_stall_bank),
      .evt_stall_empty (evt_stall_empty),
      .evt_stall_credit(evt_stall_credit)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // Credits taken by i reads and not yet returned
  logic [NUM_BANKS-1:0]               bank_take;
  logic [NUM_BANKS-1:0][CREDIT_W-1:0] taken_reg;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_take
    assign bank_take[b] = |u_dut.bank_accept_i[b*NUM_PIPES+:NUM_PIPES];
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n) begin
        taken_reg[b] <= '0;
      end else begin
        taken_reg[b] <= taken_reg[b] + CREDIT_W'(bank_take[b]) - CREDIT_W'(credit_return[b]);
      end
    end
  end

  // The scatter side returns a credit only for one it holds
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (credit_return[b]) assume (rst_n && taken_reg[b] != '0);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      assume (int'(fifo_count[p*JFIFO_CNT_W+:JFIFO_CNT_W]) <= JFIFO_DEPTH);
    end
  end

`ifdef FV_LISTS
  // Lists closed at the pipeline whose i totals have not left
  logic [NUM_PIPES-1:0][COUNT_W-1:0] closed_reg;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (!rst_n) begin
        closed_reg[p] <= '0;
      end else begin
        closed_reg[p] <= closed_reg[p] +
            COUNT_W'(issue_valid[p] && issue_meta[p*META_W+META_LIST_END_BIT]) -
            COUNT_W'(itot_pop[p]);
      end
    end
  end

  // Well-formed lists: each list is its i entry and then its j entries, the
  // last one marked, with list tags alternating. The first list after reset
  // or drain may take either tag.
  logic [NUM_PIPES-1:0] expect_i_reg;
  logic [NUM_PIPES-1:0] ltag_reg;
  logic [NUM_PIPES-1:0] ltag_free_reg;
  logic [NUM_PIPES-1:0] expect_i_next;
  logic [NUM_PIPES-1:0] ltag_next;
  logic [NUM_PIPES-1:0] ltag_free_next;
  logic [NUM_PIPES-1:0] stream_ok;

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      logic [ENT_W-1:0] entry;
      stream_ok[p]      = 1'b1;
      expect_i_next[p]  = expect_i_reg[p];
      ltag_next[p]      = ltag_reg[p];
      ltag_free_next[p] = ltag_free_reg[p];
      for (int k = 0; k < WINDOW; k++) begin
        entry = fifo_head[(p*WINDOW+k)*ENT_W+:ENT_W];
        if (k < int'(fifo_pop[p*POP_W+:POP_W])) begin
          if (ltag_free_next[p]) ltag_next[p] = entry[ENT_LTAG_BIT];
          if (entry[ENT_LTAG_BIT] != ltag_next[p] || entry[ENT_IS_I_BIT] != expect_i_next[p]) begin
            stream_ok[p] = 1'b0;
          end
          ltag_free_next[p] = 1'b0;
          if (expect_i_next[p]) begin
            if (entry[ENT_LAST_BIT]) stream_ok[p] = 1'b0;
            expect_i_next[p] = 1'b0;
          end else if (entry[ENT_LAST_BIT]) begin
            expect_i_next[p] = 1'b1;
            ltag_next[p]     = !ltag_next[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      expect_i_reg  <= '1;
      ltag_reg      <= '0;
      ltag_free_reg <= '1;
    end else begin
      expect_i_reg  <= expect_i_next;
      ltag_reg      <= ltag_next;
      ltag_free_reg <= ltag_free_next;
    end
  end

  // Lists arrive well-formed, and an i total leaves only after its list has
  // closed
  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (itot_pop[p]) assume (rst_n && closed_reg[p] != '0);
      assume (stream_ok[p]);
    end
  end
`endif

  // ==========================================================================
  // Window invariants
  // ==========================================================================
  // Dense windows, decoded banks and held reservations, which the credit and
  // bound proofs take as induction hints
`ifdef FV_WINDOW
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_window_inv
    logic [WINDOW-1:0] thermometer;
    logic              onehot_ok;

    assign thermometer = WINDOW'((1 << u_dut.g_window[p].u_window.count_reg) - 1);

    always_comb begin
      onehot_ok = 1'b1;
      for (int s = 0; s < WINDOW; s++) begin
        if (u_dut.g_window[p].u_window.valid_reg[s] &&
            u_dut.g_window[p].u_window.onehot_reg[s*NUM_BANKS+:NUM_BANKS] !=
            {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << u_dut.g_window[p].u_window.entry_reg[s*ENT_W+ENT_ATOM_LSB+:BANK_IDX_W]) begin
          onehot_ok = 1'b0;
        end
      end
    end

    a_count_range :
    assert property (@(posedge clk) !rst_n || int'(u_dut.g_window[p].u_window.count_reg) <= WINDOW);
    a_valid_dense :
    assert property (@(posedge clk) !rst_n || u_dut.g_window[p].u_window.valid_reg == thermometer);
    a_onehot_decoded :
    assert property (@(posedge clk) !rst_n || onehot_ok);
    a_held_has_i :
    assert property (@(posedge clk) !rst_n || !u_dut.g_window[p].u_window.resv_held_reg ||
                     u_dut.g_window[p].u_window.first_i != '0);
  end
`endif

  // ==========================================================================
  // List invariants
  // ==========================================================================
  // Window contents follow the list order of the stream, every list end
  // closes an open list, and every open or closed list holds one i total
`ifdef FV_LISTS
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_list_inv
    logic [      1:0] tag_open;
    logic [      1:0] last_seen;
    logic [      2:0] ends_in_flight;
    logic [      2:0] tags_open;
    logic             order_ok;
    logic             seen_i;
    logic             list_tag;
    logic             list_last;
    logic [      1:0] early_last;
    logic [ENT_W-1:0] entry;

    assign tag_open  = u_dut.g_window[p].u_window.tag_open_reg;
    assign last_seen = u_dut.g_window[p].u_window.last_seen_reg;
    assign tags_open = 3'(tag_open[0]) + 3'(tag_open[1]);

    always_comb begin
      ends_in_flight = '0;
      for (int k = 0; k <= GATHER_LAT; k++) begin
        if (u_dut.stage_valid_reg[k*NUM_PIPES+p] &&
            u_dut.stage_meta_reg[(k*NUM_PIPES+p)*META_W+META_LIST_END_BIT]) begin
          ends_in_flight = ends_in_flight + 1'b1;
        end
      end
    end

    // Entries ahead of the first unissued i belong to open lists. From that
    // i on, each list is an i and its j entries up to the last one.
    always_comb begin
      order_ok   = 1'b1;
      seen_i     = 1'b0;
      list_tag   = 1'b0;
      list_last  = 1'b0;
      early_last = 2'b00;
      for (int s = 0; s < WINDOW; s++) begin
        entry = u_dut.g_window[p].u_window.entry_reg[s*ENT_W+:ENT_W];
        if (u_dut.g_window[p].u_window.valid_reg[s]) begin
          if (!seen_i && !entry[ENT_IS_I_BIT]) begin
            if (!tag_open[entry[ENT_LTAG_BIT]]) order_ok = 1'b0;
            if (entry[ENT_LAST_BIT]) early_last[entry[ENT_LTAG_BIT]] = 1'b1;
          end else if (entry[ENT_IS_I_BIT]) begin
            if (entry[ENT_LAST_BIT]) order_ok = 1'b0;
            if (seen_i && (!list_last || entry[ENT_LTAG_BIT] == list_tag)) order_ok = 1'b0;
            seen_i    = 1'b1;
            list_tag  = entry[ENT_LTAG_BIT];
            list_last = 1'b0;
          end else begin
            if (list_last || entry[ENT_LTAG_BIT] != list_tag) order_ok = 1'b0;
            if (entry[ENT_LAST_BIT]) list_last = 1'b1;
          end
        end
      end

      // The stream continues where the window ends
      if (seen_i) begin
        if (expect_i_reg[p] != list_last || ltag_reg[p] != (list_last ? !list_tag : list_tag)) begin
          order_ok = 1'b0;
        end
      end else if (!expect_i_reg[p]) begin
        if (!tag_open[ltag_reg[p]] || last_seen[ltag_reg[p]] || early_last[ltag_reg[p]]) begin
          order_ok = 1'b0;
        end
      end

      // Nothing is taken between a reset or drain and the first list
      if (ltag_free_reg[p] && (!expect_i_reg[p] || u_dut.g_window[p].u_window.valid_reg != '0)) begin
        order_ok = 1'b0;
      end
    end

    a_list_order :
    assert property (@(posedge clk) !rst_n || order_ok);
    a_last_open :
    assert property (@(posedge clk) !rst_n || (last_seen & ~tag_open) == 2'b00);
    a_open_limit :
    assert property (@(posedge clk) !rst_n || int'(u_dut.g_window[p].u_window.open_count_reg) <= ITOT_DEPTH);
    a_open_counted :
    assert property (@(posedge clk) !rst_n || int'(u_dut.g_window[p].u_window.open_count_reg) ==
                     int'(tags_open) + int'(ends_in_flight) + int'(closed_reg[p]));
  end
`endif

  // ==========================================================================
  // Bank grant
  // ==========================================================================
`ifdef FV_GRANT
  // Bank reads delayed to the issue they feed
  logic [GATHER_LAT-1:0][NUM_BANKS-1:0]                 hist_valid;
  logic [GATHER_LAT-1:0][NUM_BANKS-1:0][     ROW_W-1:0] hist_row;
  logic [GATHER_LAT-1:0][NUM_BANKS-1:0][PIPE_IDX_W-1:0] hist_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_valid <= '0;
    end else begin
      hist_valid[0] <= gather_valid;
      for (int k = 1; k < GATHER_LAT; k++) hist_valid[k] <= hist_valid[k-1];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      hist_row[0][b]  <= gather_row[b*ROW_W+:ROW_W];
      hist_pipe[0][b] <= gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W];
    end
    for (int k = 1; k < GATHER_LAT; k++) begin
      hist_row[k]  <= hist_row[k-1];
      hist_pipe[k] <= hist_pipe[k-1];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_grant
    logic [NUM_PIPES-1:0] grant;
    logic [NUM_PIPES-1:0] accept;
    logic                 accept_reg;

    assign grant  = u_dut.bank_grant[b*NUM_PIPES+:NUM_PIPES];
    assign accept = u_dut.bank_accept[b*NUM_PIPES+:NUM_PIPES];

    always_ff @(posedge clk) accept_reg <= rst_n && accept != '0;

    a_grant_one :
    assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
    a_accept_one :
    assert property (@(posedge clk) !rst_n || (accept & (accept - 1'b1)) == '0);
    a_accept_granted :
    assert property (@(posedge clk) !rst_n || (accept & ~grant) == '0);
    a_read_is_accept :
    assert property (@(posedge clk) !rst_n || gather_valid[b] == accept_reg);
    a_read_pipe :
    assert property (@(posedge clk) !rst_n || !gather_valid[b] ||
                     int'(gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]) < NUM_PIPES);

    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_other
      a_read_pipe_distinct :
      assert property (@(posedge clk) !rst_n || !(gather_valid[b] && gather_valid[c] &&
          gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W] == gather_pipe[c*PIPE_IDX_W+:PIPE_IDX_W]));
    end

    c_refused :
    cover property (@(posedge clk) rst_n && grant != '0 && accept == '0);
  end

  c_reads_two :
  cover property (@(posedge clk) rst_n && (gather_valid & (gather_valid - 1'b1)) != '0);

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_grant
    logic [ NUM_BANKS-1:0] accept;
    logic [    META_W-1:0] meta;
    logic [ NUM_BANKS-1:0] read_hit;
    logic [BANK_IDX_W-1:0] read_bank;
    logic [     ROW_W-1:0] read_row;

    assign accept = u_dut.pipe_accept[p*NUM_BANKS+:NUM_BANKS];
    assign meta   = issue_meta[p*META_W+:META_W];

    always_comb begin
      read_bank = '0;
      read_row  = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        read_hit[b] = hist_valid[GATHER_LAT-1][b] && int'(hist_pipe[GATHER_LAT-1][b]) == p;
        if (read_hit[b]) begin
          read_bank = read_bank | BANK_IDX_W'(b);
          read_row  = read_row | hist_row[GATHER_LAT-1][b];
        end
      end
    end

    a_pipe_accept_one :
    assert property (@(posedge clk) !rst_n || (accept & (accept - 1'b1)) == '0);
    a_issue_has_read :
    assert property (@(posedge clk) !rst_n ||
                     (read_hit != '0) == (issue_valid[p] && !meta[META_BUBBLE_BIT]));
    a_issue_one_read :
    assert property (@(posedge clk) !rst_n || (read_hit & (read_hit - 1'b1)) == '0);
    a_issue_bank :
    assert property (@(posedge clk) !rst_n || read_hit == '0 ||
                     meta[ENT_ATOM_LSB+:BANK_IDX_W] == read_bank);
    a_issue_row :
    assert property (@(posedge clk) !rst_n || read_hit == '0 ||
                     meta[ENT_ATOM_LSB+BANK_IDX_W+:ROW_W] == read_row);
  end
`endif

  // ==========================================================================
  // Credits
  // ==========================================================================
`ifdef FV_CREDIT
  // Reservation held by each pipeline, by bank
  logic [NUM_BANKS-1:0][NUM_PIPES-1:0] held;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_held
    logic [NUM_BANKS-1:0] first_bank;

    always_comb begin
      first_bank = '0;
      for (int s = 0; s < WINDOW; s++) begin
        if (u_dut.g_window[p].u_window.first_i[s]) begin
          first_bank = first_bank | u_dut.g_window[p].u_window.onehot_reg[s*NUM_BANKS+:NUM_BANKS];
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        held[b][p] = u_dut.g_window[p].u_window.resv_held_reg && first_bank[b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_credit
    logic [CREDIT_W-1:0] home;
    logic [CREDIT_W-1:0] reserved;
    logic [CREDIT_W-1:0] holders;

    assign home     = u_dut.g_bank[b].u_bank.home_reg;
    assign reserved = u_dut.g_bank[b].u_bank.reserved_reg;

    // Pipelines whose oldest unissued i entry holds a reservation of this bank
    always_comb begin
      holders = '0;
      for (int p = 0; p < NUM_PIPES; p++) holders = holders + CREDIT_W'(held[b][p]);
    end

    a_home_range :
    assert property (@(posedge clk) !rst_n || int'(home) <= CREDITS);
    a_reserved_range :
    assert property (@(posedge clk) !rst_n || int'(reserved) <= CREDITS);
    a_taken_range :
    assert property (@(posedge clk) !rst_n || int'(taken_reg[b]) <= CREDITS);
    a_credit_sum :
    assert property (@(posedge clk) !rst_n || int'(home) + int'(reserved) + int'(taken_reg[b]) == CREDITS);
    a_reserved_held :
    assert property (@(posedge clk) !rst_n || reserved == holders);
    a_take_reserved :
    assert property (@(posedge clk) !rst_n || !bank_take[b] || reserved != '0);

    c_all_taken :
    cover property (@(posedge clk) rst_n && int'(taken_reg[b]) == CREDITS &&
                    u_dut.bank_resv[b*NUM_PIPES+:NUM_PIPES] != '0);
  end
`endif

  // ==========================================================================
  // Grant bound
  // ==========================================================================
`ifdef FV_BOUND
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_bound
    logic [NUM_BANKS-1:0] head;
    logic [NUM_BANKS-1:0] accept;
    logic                 waiting;
    logic [   WAIT_W-1:0] wait_reg;
    logic                 wait_prev_reg;
    logic [NUM_BANKS-1:0] head_prev_reg;
    logic [    ENT_W-1:0] entry_prev_reg;

    // A drain masks the grants taken but not the requests
    assign head    = u_dut.pipe_head[p*NUM_BANKS+:NUM_BANKS] & {NUM_BANKS{!drain}};
    assign accept  = u_dut.pipe_accept[p*NUM_BANKS+:NUM_BANKS];
    assign waiting = head != '0 && accept != head;

    // Cycles in which the eligible oldest entry was refused
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting) begin
        wait_reg <= '0;
      end else begin
        wait_reg <= wait_reg + 1'b1;
      end
      wait_prev_reg  <= rst_n && waiting;
      head_prev_reg  <= head;
      entry_prev_reg <= u_dut.g_window[p].u_window.entry_reg[0+:ENT_W];
    end

    a_head_bound :
    assert property (@(posedge clk) !rst_n || int'(wait_reg) <= NUM_PIPES - 1);
    a_head_stays :
    assert property (@(posedge clk) !rst_n || !wait_prev_reg || drain ||
                     (head == head_prev_reg && u_dut.g_window[p].u_window.entry_reg[0+:ENT_W] == entry_prev_reg));
    a_head_first :
    assert property (@(posedge clk) !rst_n || head == '0 || u_dut.g_window[p].u_window.eligible[0]);
    a_head_oldest :
    assert property (@(posedge clk) !rst_n || u_dut.g_window[p].u_window.eligible[0] ||
                     u_dut.g_window[p].u_window.eligible == '0);

    c_head_longest :
    cover property (@(posedge clk) rst_n && int'(wait_reg) == NUM_PIPES - 1);
  end
`endif

endmodule
