// ============================================================================
// vmd_scatter.v : scatter crossbar, bank queues and store read-out
// ============================================================================

module vmd_scatter (
    clk,
    rst_n,
    j_valid,
    j_con,
    itot_valid,
    itot_ready,
    itot_con,
    credit_return,
    imp_valid,
    imp_ready,
    imp_con,
    sweep_start,
    sweep_busy,
    store_start,
    store_first,
    store_count,
    store_clear,
    store_trailer,
    store_busy,
    trailer,
    sdata_valid,
    sdata_ready,
    sdata_data,
    sdata_strb,
    scatter_idle
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam ARB_N = NUM_PIPES + 1;
  localparam ARB_IDX_W = $clog2(ARB_N);
  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam LAST_BANK = NUM_BANKS - 1;
  localparam PAIRS = NUM_BANKS / 2;
  localparam PAIR_IDX_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam BEAT_IDX_W = PAIR_IDX_W + ROW_W;
  localparam UPD_W = ROW_W + ACC_W;
  localparam QUEUE_CNT_W = $clog2(SCATTER_QDEPTH + 1);
  localparam COMPONENTS = 3;

  // Record beats issued but not yet taken, in flight or in the output FIFO
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = 3;
  localparam OUT_W = 2 * ACC_W + 1;
  localparam HALF_STRB_W = STRB_W / 2;

  input wire clk;
  input wire rst_n;

  // Contributions
  input wire [NUM_PIPES-1:0] j_valid;
  input wire [NUM_PIPES*CON_W-1:0] j_con;
  input wire [NUM_PIPES-1:0] itot_valid;
  output wire [NUM_PIPES-1:0] itot_ready;
  // Atom bits above the bank and row stay zero when MAX_ATOMS is below 2^14.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_PIPES*CON_W-1:0] itot_con;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [NUM_BANKS-1:0] credit_return;

  // Import adds
  input wire imp_valid;
  output wire imp_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CON_W-1:0] imp_con;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep and store
  input wire sweep_start;
  output wire sweep_busy;
  input wire store_start;
  // Atom bits above the bank and row stay zero when MAX_ATOMS is below 2^14.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ATOM_W-1:0] store_first;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ATOM_CNT_W-1:0] store_count;
  input wire store_clear;
  input wire store_trailer;
  output wire store_busy;
  input wire [TRAILER_W-1:0] trailer;
  output wire sdata_valid;
  input wire sdata_ready;
  output wire [BEAT_W-1:0] sdata_data;
  output wire [STRB_W-1:0] sdata_strb;

  output wire scatter_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // i totals held for the banks, pipeline p at p*W
  wire [            NUM_PIPES-1:0] held_valid;
  wire [  NUM_PIPES*NUM_BANKS-1:0] held_bank;
  wire [      NUM_PIPES*UPD_W-1:0] held_entry;
  reg  [            NUM_PIPES-1:0] itot_taken;

  // Import add hold
  reg                              imp_held_valid_reg;
  reg  [            NUM_BANKS-1:0] imp_held_bank_reg;
  reg  [                UPD_W-1:0] imp_held_entry_reg;
  wire                             imp_taken;

  // Per-bank signals, bank b at b*W
  wire [  NUM_BANKS*NUM_PIPES-1:0] bank_itot_grant;
  wire [            NUM_BANKS-1:0] bank_imp_grant;
  wire [            NUM_BANKS-1:0] bank_queue_valid;
  wire [            NUM_BANKS-1:0] bank_upd_valid;
  wire [            NUM_BANKS-1:0] bank_idle;

  // Observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  NUM_BANKS*NUM_PIPES-1:0] bank_itot_req;
  wire [            NUM_BANKS-1:0] bank_imp_req;
  wire [            NUM_BANKS-1:0] bank_queue_push;
  wire [            NUM_BANKS-1:0] bank_queue_ready;
  wire [NUM_BANKS*QUEUE_CNT_W-1:0] bank_queue_count;
  wire [            NUM_BANKS-1:0] bank_upd_itot;
  wire [            NUM_BANKS-1:0] bank_upd_imp;
  wire [      NUM_BANKS*ROW_W-1:0] bank_store_row;
  wire                             out_fifo_ready;
  wire [            OUT_CNT_W-1:0] out_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      NUM_BANKS*ACC_W-1:0] bank_store_data;
  wire [            NUM_BANKS-1:0] bank_store_rd;

  // Store sequencer
  reg                              store_busy_reg;
  reg                              store_clear_reg;
  reg                              store_odd_reg;
  reg                              trailer_en_reg;
  reg  [           BEAT_IDX_W-1:0] last_beat_reg;
  reg  [           BEAT_IDX_W-1:0] issue_beat_reg;
  reg                              issue_done_reg;
  reg  [             BEAT_IDX_W:0] beats_left_reg;
  reg                              trailer_reg;
  reg  [            OUT_CNT_W-1:0] outstanding_reg;

  // Next lower atom of the read-out: its bank one-hot and its row, and the
  // row of the atom after it
  reg  [            NUM_BANKS-1:0] seq_sel_reg;
  reg  [                ROW_W-1:0] seq_low_row_reg;
  reg  [                ROW_W-1:0] seq_up_row_reg;

  reg                              rd_valid_reg;
  reg  [            NUM_BANKS-1:0] rd_sel_reg;
  reg  [            NUM_BANKS-1:0] rd_low_sel_reg;
  reg  [                ROW_W-1:0] rd_low_row_reg;
  reg  [                ROW_W-1:0] rd_up_row_reg;
  reg                              rd_upper_reg;
  reg                              hold_valid_reg;
  reg  [            NUM_BANKS-1:0] hold_low_sel_reg;
  reg                              hold_upper_reg;
  reg                              pick_valid_reg;
  reg  [            NUM_BANKS-1:0] pick_low_sel_reg;
  reg  [            NUM_BANKS-1:0] pick_up_sel_reg;
  reg                              pick_upper_reg;

  // Sweep
  reg                              sweep_busy_reg;
  reg  [                ROW_W-1:0] sweep_row_reg;

  genvar bank;
  genvar pipe;

  // ==========================================================================
  // i-total hold
  // ==========================================================================

  // Each pipeline's i-total head is taken into a register before it meets
  // the bank arbiters, so itot_ready depends on local registers only and no
  // path runs from itot_con back to itot_ready.
  generate
    for (pipe = 0; pipe < NUM_PIPES; pipe = pipe + 1) begin : g_itot
      wire [BANK_IDX_W-1:0] head_bank = itot_con[pipe*CON_W+CON_ATOM_LSB+:BANK_IDX_W];
      wire                  hold_load = itot_valid[pipe] && itot_ready[pipe];
      reg                   held_valid_reg;
      reg  [ NUM_BANKS-1:0] held_bank_reg;
      reg  [     UPD_W-1:0] held_entry_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          held_valid_reg <= 1'b0;
        end else begin
          held_valid_reg <= hold_load || (held_valid_reg && !itot_taken[pipe]);
        end
      end

      always @(posedge clk) begin
        if (hold_load) begin
          held_bank_reg <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << head_bank;
          held_entry_reg <= {
            itot_con[pipe*CON_W+CON_FX_LSB+:ACC_W],
            itot_con[pipe*CON_W+CON_ATOM_LSB+BANK_IDX_W+:ROW_W]
          };
        end
      end

      assign held_valid[pipe]                     = held_valid_reg;
      assign held_bank[pipe*NUM_BANKS+:NUM_BANKS] = held_bank_reg;
      assign held_entry[pipe*UPD_W+:UPD_W]        = held_entry_reg;
      assign itot_ready[pipe]                     = rst_n && (!held_valid_reg || itot_taken[pipe]);
    end
  endgenerate

  // ==========================================================================
  // Import hold
  // ==========================================================================

  // An import add waits here like a pipeline's i total and is one more
  // requester of each bank's arbiter. It holds no scatter credit, so the
  // engine keeps every run out of the scatter while imports are added.
  wire [BANK_IDX_W-1:0] imp_bank = imp_con[CON_ATOM_LSB+:BANK_IDX_W];
  wire                  imp_load = imp_valid && imp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      imp_held_valid_reg <= 1'b0;
    end else begin
      imp_held_valid_reg <= imp_load || (imp_held_valid_reg && !imp_taken);
    end
  end

  always @(posedge clk) begin
    if (imp_load) begin
      imp_held_bank_reg  <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << imp_bank;
      imp_held_entry_reg <= {imp_con[CON_FX_LSB+:ACC_W], imp_con[CON_ATOM_LSB+BANK_IDX_W+:ROW_W]};
    end
  end

  assign imp_taken = |bank_imp_grant;
  assign imp_ready = rst_n && (!imp_held_valid_reg || imp_taken);

  // ==========================================================================
  // Banks
  // ==========================================================================

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank

      // Crossbar
      // The scheduler grants a bank once per cycle and every pipeline has the
      // same latency, so at most one pipeline hits a bank in a cycle.
      localparam [BANK_IDX_W-1:0] BANK_ID = bank;

      wire    [NUM_PIPES-1:0] j_hit;
      wire    [NUM_PIPES-1:0] itot_req;
      wire                    imp_req;
      reg     [    UPD_W-1:0] j_entry;
      reg     [    UPD_W-1:0] itot_entry;
      integer                 hit_pipe;

      for (pipe = 0; pipe < NUM_PIPES; pipe = pipe + 1) begin : g_pipe
        wire [BANK_IDX_W-1:0] j_bank = j_con[pipe*CON_W+CON_ATOM_LSB+:BANK_IDX_W];
        assign j_hit[pipe]    = j_valid[pipe] && (j_bank == BANK_ID);
        assign itot_req[pipe] = held_valid[pipe] && held_bank[pipe*NUM_BANKS+bank];
      end

      assign imp_req = imp_held_valid_reg && imp_held_bank_reg[bank];

      always @(*) begin
        j_entry = {UPD_W{1'b0}};
        for (hit_pipe = 0; hit_pipe < NUM_PIPES; hit_pipe = hit_pipe + 1) begin
          if (j_hit[hit_pipe]) begin
            j_entry = j_entry | {j_con[hit_pipe*CON_W+CON_FX_LSB+:ACC_W],
                                 j_con[hit_pipe*CON_W+CON_ATOM_LSB+BANK_IDX_W+:ROW_W]};
          end
        end
      end

      // Queue
      wire [      UPD_W-1:0] queue_head;
      wire                   queue_valid;
      wire                   queue_pop;
      wire [QUEUE_CNT_W-1:0] queue_count;

      vmd_fifo #(
          .WIDTH(UPD_W),
          .DEPTH(SCATTER_QDEPTH),
          .CNT_W(QUEUE_CNT_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (|j_hit),
          .in_ready (bank_queue_ready[bank]),
          .in_data  (j_entry),
          .out_valid(queue_valid),
          .out_ready(queue_pop),
          .out_data (queue_head),
          .count    (queue_count)
      );

      // i-total arbiter
      // Held i totals and the import add sit at the top. Every grant is taken
      // at once, ahead of the queue.
      wire [    ARB_N-1:0] arb_grant;
      wire                 hold_take;
      wire [NUM_PIPES-1:0] itot_grant = arb_grant[NUM_PIPES-1:0];
      wire                 imp_grant = arb_grant[NUM_PIPES];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ARB_IDX_W-1:0] arb_grant_idx;
      /* verilator lint_on UNUSEDSIGNAL */

      vmd_rr_arb #(
          .N    (ARB_N),
          .IDX_W(ARB_IDX_W)
      ) u_itot_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        ({imp_req, itot_req}),
          .grant      (arb_grant),
          .grant_idx  (arb_grant_idx),
          .grant_valid(hold_take),
          .accept     (hold_take)
      );

      // The one-hot grant drives the select, which keeps the offset
      // arithmetic of an indexed select off this path.
      always @(*) begin
        itot_entry = imp_grant ? imp_held_entry_reg : {UPD_W{1'b0}};
        for (hit_pipe = 0; hit_pipe < NUM_PIPES; hit_pipe = hit_pipe + 1) begin
          if (itot_grant[hit_pipe]) begin
            itot_entry = itot_entry | held_entry[hit_pipe*UPD_W+:UPD_W];
          end
        end
      end

      assign queue_pop = !hold_take;

      // Update register
      // Only a pipeline's i total returns a credit when it is written.
      reg             upd_valid_reg;
      reg             upd_itot_reg;
      reg             upd_imp_reg;
      reg [UPD_W-1:0] upd_entry_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          upd_valid_reg <= 1'b0;
          upd_itot_reg  <= 1'b0;
          upd_imp_reg   <= 1'b0;
        end else begin
          upd_valid_reg <= hold_take || queue_valid;
          upd_itot_reg  <= hold_take && !imp_grant;
          upd_imp_reg   <= imp_grant;
        end
      end

      always @(posedge clk) begin
        if (hold_take) begin
          upd_entry_reg <= itot_entry;
        end else if (queue_valid) begin
          upd_entry_reg <= queue_head;
        end
      end

      // Accumulator
      // The lower atom's bank reads its row, and the other bank its upper
      // atom's row, which is one further when the pair wraps to bank 0.
      wire [ROW_W-1:0] store_row = rd_low_sel_reg[bank] ? rd_low_row_reg : rd_up_row_reg;

      assign bank_store_rd[bank] = rd_sel_reg[bank];

      vmd_accum_bank u_accum (
          .clk           (clk),
          .rst_n         (rst_n),
          .upd_valid     (upd_valid_reg),
          .upd_row       (upd_entry_reg[ROW_W-1:0]),
          .upd_data      (upd_entry_reg[ROW_W+:ACC_W]),
          .upd_itot      (upd_itot_reg),
          .credit_return (credit_return[bank]),
          .store_rd_en   (bank_store_rd[bank]),
          .store_rd_row  (store_row),
          .store_rd_clear(store_clear_reg),
          .store_rd_data (bank_store_data[bank*ACC_W+:ACC_W]),
          .sweep_en      (sweep_busy_reg),
          .sweep_row     (sweep_row_reg),
          .idle          (bank_idle[bank])
      );

      assign bank_itot_req[bank*NUM_PIPES+:NUM_PIPES]        = itot_req;
      assign bank_itot_grant[bank*NUM_PIPES+:NUM_PIPES]      = itot_grant;
      assign bank_imp_req[bank]                              = imp_req;
      assign bank_imp_grant[bank]                            = imp_grant;
      assign bank_queue_push[bank]                           = |j_hit;
      assign bank_queue_valid[bank]                          = queue_valid;
      assign bank_queue_count[bank*QUEUE_CNT_W+:QUEUE_CNT_W] = queue_count;
      assign bank_upd_valid[bank]                            = upd_valid_reg;
      assign bank_upd_itot[bank]                             = upd_itot_reg;
      assign bank_upd_imp[bank]                              = upd_imp_reg;
      assign bank_store_row[bank*ROW_W+:ROW_W]               = store_row;
    end
  endgenerate

  // A held i total has one atom, so at most one bank grants it.
  integer grant_bank;

  always @(*) begin
    itot_taken = {NUM_PIPES{1'b0}};
    for (grant_bank = 0; grant_bank < NUM_BANKS; grant_bank = grant_bank + 1) begin
      itot_taken = itot_taken | bank_itot_grant[grant_bank*NUM_PIPES+:NUM_PIPES];
    end
  end


  // ==========================================================================
  // Sweep
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_reg <= 1'b0;
      sweep_row_reg  <= {ROW_W{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (&sweep_row_reg) begin
        sweep_busy_reg <= 1'b0;
      end
    end else if (sweep_start) begin
      sweep_busy_reg <= 1'b1;
      sweep_row_reg  <= {ROW_W{1'b0}};
    end
  end

  assign sweep_busy = sweep_busy_reg;

  // ==========================================================================
  // Store sequencer
  // ==========================================================================

  // Beat k holds atoms a = first + 2k and a + 1. Consecutive atoms sit in
  // consecutive banks, so the lower bank one-hot turns by two each beat and
  // the upper one is the lower turned by one.
  wire out_valid;
  wire out_ready;
  wire [OUT_W-1:0] out_data;
  wire out_pop = out_valid && out_ready;
  wire trailer_take = trailer_reg && sdata_ready;
  wire records_end = out_pop && (beats_left_reg == {{BEAT_IDX_W{1'b0}}, 1'b1});
  wire [OUT_CNT_W-1:0] outstanding_left = outstanding_reg - {{(OUT_CNT_W - 1) {1'b0}}, out_pop};
  wire issue = store_busy_reg && !issue_done_reg && (outstanding_left < OUT_DEPTH[OUT_CNT_W-1:0]);
  wire count_odd = store_count[0];
  wire count_zero = (store_count == {ATOM_CNT_W{1'b0}});
  wire [BEAT_IDX_W-1:0] count_half = store_count[BEAT_IDX_W:1];
  wire [BEAT_IDX_W-1:0] count_last_beat = count_half - {{(BEAT_IDX_W - 1) {1'b0}}, !count_odd};
  wire [BEAT_IDX_W:0] count_beats = store_count[BEAT_IDX_W+1:1] + {{BEAT_IDX_W{1'b0}}, count_odd};

  // First atom
  wire [BANK_IDX_W-1:0] first_bank = store_first[BANK_IDX_W-1:0];
  wire [ROW_W-1:0] first_row = store_first[BANK_IDX_W+:ROW_W];
  wire first_wraps = (first_bank == LAST_BANK[BANK_IDX_W-1:0]);

  // Bank one-hot of the atom step places further on
  function [NUM_BANKS-1:0] turn(input [NUM_BANKS-1:0] sel, input integer step);
    integer turn_bank;
    begin
      turn = {NUM_BANKS{1'b0}};
      for (turn_bank = 0; turn_bank < NUM_BANKS; turn_bank = turn_bank + 1) begin
        turn[(turn_bank+step)%NUM_BANKS] = sel[turn_bank];
      end
    end
  endfunction

  wire [NUM_BANKS-1:0] seq_up_sel = turn(seq_sel_reg, 1);
  wire [NUM_BANKS-1:0] seq_next_sel = turn(seq_sel_reg, 2);
  wire [NUM_BANKS-1:0] hold_up_sel = turn(hold_low_sel_reg, 1);

  // A row advances when its atom is in one of the last two banks
  wire low_row_step = seq_sel_reg[NUM_BANKS-1] || seq_sel_reg[NUM_BANKS-2];
  wire up_row_step = seq_up_sel[NUM_BANKS-1] || seq_up_sel[NUM_BANKS-2];
  wire issue_upper = !(store_odd_reg && issue_beat_reg == last_beat_reg);

  reg [OUT_CNT_W-1:0] outstanding_next;

  always @(*) begin
    outstanding_next = outstanding_left;
    if (issue) begin
      outstanding_next = outstanding_left + 1'b1;
    end
  end

  // A zero count without the trailer has nothing to send, so the store does
  // not start.
  always @(posedge clk) begin
    if (!rst_n) begin
      store_busy_reg  <= 1'b0;
      store_clear_reg <= 1'b0;
      store_odd_reg   <= 1'b0;
      trailer_en_reg  <= 1'b0;
      last_beat_reg   <= {BEAT_IDX_W{1'b0}};
      issue_beat_reg  <= {BEAT_IDX_W{1'b0}};
      issue_done_reg  <= 1'b0;
      beats_left_reg  <= {(BEAT_IDX_W + 1) {1'b0}};
      trailer_reg     <= 1'b0;
      outstanding_reg <= {OUT_CNT_W{1'b0}};
      seq_sel_reg     <= {NUM_BANKS{1'b0}};
      seq_low_row_reg <= {ROW_W{1'b0}};
      seq_up_row_reg  <= {ROW_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;

      if (!store_busy_reg) begin
        if (store_start) begin
          store_busy_reg  <= store_trailer || !count_zero;
          store_clear_reg <= store_clear;
          store_odd_reg   <= count_odd;
          trailer_en_reg  <= store_trailer;
          last_beat_reg   <= count_last_beat;
          issue_beat_reg  <= {BEAT_IDX_W{1'b0}};
          issue_done_reg  <= count_zero;
          beats_left_reg  <= count_beats;
          trailer_reg     <= count_zero && store_trailer;
          seq_sel_reg     <= {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << first_bank;
          seq_low_row_reg <= first_row;
          seq_up_row_reg  <= first_row + {{(ROW_W - 1) {1'b0}}, first_wraps};
        end
      end else begin
        if (issue) begin
          issue_beat_reg  <= issue_beat_reg + 1'b1;
          seq_sel_reg     <= seq_next_sel;
          seq_low_row_reg <= seq_low_row_reg + {{(ROW_W - 1) {1'b0}}, low_row_step};
          seq_up_row_reg  <= seq_up_row_reg + {{(ROW_W - 1) {1'b0}}, up_row_step};
          if (issue_beat_reg == last_beat_reg) begin
            issue_done_reg <= 1'b1;
          end
        end
        if (out_pop) begin
          beats_left_reg <= beats_left_reg - 1'b1;
        end
        if (records_end) begin
          if (trailer_en_reg) begin
            trailer_reg <= 1'b1;
          end else begin
            store_busy_reg <= 1'b0;
          end
        end
        if (trailer_take) begin
          store_busy_reg <= 1'b0;
          trailer_reg    <= 1'b0;
        end
      end
    end
  end

  // Read, RAM, bank register, then the output FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg   <= 1'b0;
      rd_sel_reg     <= {NUM_BANKS{1'b0}};
      hold_valid_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= issue;
      rd_sel_reg     <= issue ? (seq_sel_reg | (seq_up_sel & {NUM_BANKS{issue_upper}})) :
          {NUM_BANKS{1'b0}};
      hold_valid_reg <= rd_valid_reg;
      pick_valid_reg <= hold_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_low_sel_reg <= seq_sel_reg;
      rd_low_row_reg <= seq_low_row_reg;
      rd_up_row_reg  <= seq_up_row_reg;
      rd_upper_reg   <= issue_upper;
    end
    if (rd_valid_reg) begin
      hold_low_sel_reg <= rd_low_sel_reg;
      hold_upper_reg   <= rd_upper_reg;
    end
    if (hold_valid_reg) begin
      pick_low_sel_reg <= hold_low_sel_reg;
      pick_up_sel_reg  <= hold_up_sel & {NUM_BANKS{hold_upper_reg}};
      pick_upper_reg   <= hold_upper_reg;
    end
  end

  integer             pick_bank;
  reg     [ACC_W-1:0] pick_lower;
  reg     [ACC_W-1:0] pick_upper;

  always @(*) begin
    pick_lower = {ACC_W{1'b0}};
    pick_upper = {ACC_W{1'b0}};
    for (pick_bank = 0; pick_bank < NUM_BANKS; pick_bank = pick_bank + 1) begin
      if (pick_low_sel_reg[pick_bank]) begin
        pick_lower = pick_lower | bank_store_data[pick_bank*ACC_W+:ACC_W];
      end
      if (pick_up_sel_reg[pick_bank]) begin
        pick_upper = pick_upper | bank_store_data[pick_bank*ACC_W+:ACC_W];
      end
    end
  end

  vmd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pick_valid_reg),
      .in_ready (out_fifo_ready),
      .in_data  ({pick_upper_reg, pick_upper, pick_lower}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_fifo_count)
  );

  assign out_ready = sdata_ready && !trailer_reg;

  // ==========================================================================
  // Beat format
  // ==========================================================================

  function [RECORD_W-1:0] force_record(input [ACC_W-1:0] row);
    integer comp;
    begin
      force_record = {RECORD_W{1'b0}};
      for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin
        force_record[comp*ENERGY_W+:ENERGY_W] = {
          {(ENERGY_W - FORCE_W) {row[comp*FORCE_W+FORCE_W-1]}}, row[comp*FORCE_W+:FORCE_W]
        };
      end
      force_record[COMPONENTS*ENERGY_W+:FLAGS_W] = row[COMPONENTS*FORCE_W+:FLAGS_W];
    end
  endfunction

  wire out_upper = out_data[2*ACC_W];

  assign sdata_valid = rst_n && (trailer_reg || out_valid);
  assign sdata_data = trailer_reg ? trailer : {force_record(
      out_data[ACC_W+:ACC_W]
  ), force_record(
      out_data[0+:ACC_W]
  )};
  assign sdata_strb = trailer_reg ? {STRB_W{1'b1}} :
      {{HALF_STRB_W{out_upper}}, {HALF_STRB_W{1'b1}}};
  assign store_busy = store_busy_reg;

  // ==========================================================================
  // Idle
  // ==========================================================================

  assign scatter_idle = !store_busy_reg && !sweep_busy_reg && !(|held_valid) && !imp_held_valid_reg &&
      !(|bank_queue_valid) && !(|bank_upd_valid) && (&bank_idle);

endmodule
