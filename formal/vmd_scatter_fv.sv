// ============================================================================
// vmd_scatter_fv.sv : proof harness for the scatter queues
// ============================================================================

`ifndef FV_PIPES
`define FV_PIPES 2
`endif
`ifndef FV_BANKS
`define FV_BANKS 2
`endif

module vmd_scatter_fv (
    clk,
    rst_n,
    j_valid,
    j_con,
    itot_valid,
    itot_con,
    imp_valid,
    imp_con,
    gap,
    sdata_ready
);

  parameter NUM_PIPES = `FV_PIPES;
  parameter NUM_BANKS = `FV_BANKS;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam QUEUE_CNT_W = $clog2(SCATTER_QDEPTH + 1);
  localparam COUNT_W = 5;
  localparam QUEUE_BOUND = CREDITS + 1;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PIPES-1:0] j_valid;
  input logic [NUM_PIPES*CON_W-1:0] j_con;
  input logic [NUM_PIPES-1:0] itot_valid;
  input logic [NUM_PIPES*CON_W-1:0] itot_con;
  input logic imp_valid;
  input logic [CON_W-1:0] imp_con;
  input logic [NUM_BANKS-1:0] gap;
  input logic sdata_ready;

  // ==========================================================================
  // Design
  // ==========================================================================
  // Store and sweep are left out: they start only when the unit is idle.
  logic [NUM_PIPES-1:0] itot_ready;
  logic [NUM_BANKS-1:0] credit_return;
  logic                 imp_ready;
  logic                 sweep_busy;
  logic                 store_busy;
  logic                 sdata_valid;
  logic [   BEAT_W-1:0] sdata_data;
  logic [   STRB_W-1:0] sdata_strb;
  logic                 scatter_idle;

  vmd_scatter #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .j_valid      (j_valid),
      .j_con        (j_con),
      .itot_valid   (itot_valid),
      .itot_ready   (itot_ready),
      .itot_con     (itot_con),
      .credit_return(credit_return),
      .imp_valid    (imp_valid),
      .imp_ready    (imp_ready),
      .imp_con      (imp_con),
      .sweep_start  (1'b0),
      .sweep_busy   (sweep_busy),
      .store_start  (1'b0),
      .store_first  ('0),
      .store_count  ('0),
      .store_clear  (1'b0),
      .store_trailer(1'b1),
      .store_busy   (store_busy),
      .trailer      ('0),
      .sdata_valid  (sdata_valid),
      .sdata_ready  (sdata_ready),
      .sdata_data   (sdata_data),
      .sdata_strb   (sdata_strb),
      .scatter_idle (scatter_idle)
  );

  // ==========================================================================
  // Bank decode
  // ==========================================================================
  logic [NUM_BANKS-1:0][NUM_PIPES-1:0] j_hit;
  logic [NUM_BANKS-1:0][NUM_PIPES-1:0] itot_load;
  logic [NUM_BANKS-1:0][NUM_PIPES-1:0] itot_held;
  logic [NUM_BANKS-1:0]                imp_load;
  logic [NUM_BANKS-1:0]                imp_held;
  logic [NUM_BANKS-1:0]                take;
  logic [NUM_BANKS-1:0][  COUNT_W-1:0] load_count;
  logic [NUM_BANKS-1:0][  COUNT_W-1:0] held_count;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      load_count[b] = '0;
      held_count[b] = '0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        j_hit[b][p] = j_valid[p] && j_con[p*CON_W+CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(b);
        itot_load[b][p] = itot_valid[p] && itot_ready[p] &&
            itot_con[p*CON_W+CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(b);
        itot_held[b][p] = u_dut.held_valid[p] && u_dut.held_bank[p*NUM_BANKS+b];
        load_count[b] = load_count[b] + COUNT_W'(itot_load[b][p]);
        held_count[b] = held_count[b] + COUNT_W'(itot_held[b][p]);
      end
      imp_load[b] = imp_valid && imp_ready && imp_con[CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(b);
      imp_held[b] = u_dut.imp_held_valid_reg && u_dut.imp_held_bank_reg[b];
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Per bank, the lists of the pipelines stand for the credit discipline. A
  // list starts with its i read (gap), which takes the bank's gather slot, so
  // no j arrives at the bank in that cycle, and it needs a free credit. Its i
  // total is handed over later, and the credit comes back when that total is
  // written. open counts lists whose i total has not been handed over, and
  // credits counts lists whose credit has not come back.
  logic                              init_reg = 1'b1;
  logic                              run_reg;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] open_reg;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] credits_reg;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] waiting_reg;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] owed_reg;
  logic [NUM_PIPES-1:0]              itot_wait_reg;
  logic [NUM_PIPES-1:0][  CON_W-1:0] itot_con_reg;
  logic                              imp_wait_reg;
  logic [    CON_W-1:0]              imp_con_reg;
  logic                              exclusive;
  logic                              imp_held_prev_reg;

  always_ff @(posedge clk) begin
    init_reg <= 1'b0;
    run_reg  <= rst_n;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n) begin
        open_reg[b]    <= '0;
        credits_reg[b] <= '0;
        waiting_reg[b] <= '0;
        owed_reg[b]    <= '0;
      end else begin
        open_reg[b] <= open_reg[b] + COUNT_W'(gap[b]) - load_count[b];
        credits_reg[b] <= credits_reg[b] + COUNT_W'(gap[b]) - COUNT_W'(credit_return[b]);
        waiting_reg[b] <= waiting_reg[b] + COUNT_W'(j_hit[b] != '0) + load_count[b] +
            COUNT_W'(imp_load[b]) - COUNT_W'(take[b]);
        owed_reg[b] <= owed_reg[b] + load_count[b] - COUNT_W'(credit_return[b]);
      end
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      itot_wait_reg[p] <= rst_n && itot_valid[p] && !itot_ready[p];
      itot_con_reg[p]  <= itot_con[p*CON_W+:CON_W];
    end
    imp_wait_reg <= rst_n && imp_valid && !imp_ready;
    imp_held_prev_reg <= rst_n && u_dut.imp_held_valid_reg;
    imp_con_reg <= imp_con;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_take
    assign take[b] = u_dut.g_bank[b].hold_take || u_dut.g_bank[b].queue_valid;
  end

  // The engine keeps runs and imports apart: while an add is offered, no
  // contribution or i total is valid or held, and no list is open or starts.
  assign exclusive = j_valid == '0 && itot_valid == '0 && u_dut.held_valid == '0 &&
      open_reg == '0 && gap == '0;

  always_comb begin
    if (init_reg) assume (!rst_n);

    // Nothing arrives in reset or in the first cycle after it
    if (!rst_n || !run_reg) assume (j_valid == '0 && itot_valid == '0 && !imp_valid && gap == '0);

    // Offers are held until taken
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (rst_n && itot_wait_reg[p]) begin
        assume (itot_valid[p] && itot_con[p*CON_W+:CON_W] == itot_con_reg[p]);
      end
    end
    if (rst_n && imp_wait_reg) assume (imp_valid && imp_con == imp_con_reg);

    for (int b = 0; b < NUM_BANKS; b++) begin
      // One j per bank and cycle, from the exclusive gather grant
      assume ((j_hit[b] & (j_hit[b] - 1'b1)) == '0);

      // A list start takes the bank's slot and a free credit
      if (gap[b]) assume (j_hit[b] == '0 && int'(credits_reg[b]) < CREDITS);

      // An i total is handed over only for a started list
      assume (load_count[b] <= open_reg[b]);
    end

    if (imp_valid) assume (exclusive);
  end

  // ==========================================================================
  // Induction hints
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hint
    logic [QUEUE_CNT_W-1:0] count;
    logic [    COUNT_W-1:0] bank_itot;

    assign count = u_dut.g_bank[b].u_queue.count_reg;
    assign bank_itot = COUNT_W'(u_dut.g_bank[b].upd_itot_reg) +
        COUNT_W'(u_dut.g_bank[b].u_accum.b_itot_reg) + COUNT_W'(u_dut.g_bank[b].u_accum.c_itot_reg) +
        COUNT_W'(u_dut.g_bank[b].u_accum.d_itot_reg) + COUNT_W'(u_dut.g_bank[b].u_accum.e_itot_reg);

    h_queue_flags :
    assert property (@(posedge clk) !rst_n || !run_reg ||
                     (u_dut.g_bank[b].u_queue.out_valid_reg == (count != '0) &&
                      u_dut.g_bank[b].u_queue.in_ready_reg == (int'(count) != SCATTER_QDEPTH)));
    h_itot_valid :
    assert property (@(posedge clk) !rst_n ||
                     ((!u_dut.g_bank[b].upd_itot_reg || u_dut.g_bank[b].upd_valid_reg) &&
                      (!u_dut.g_bank[b].u_accum.b_itot_reg || u_dut.g_bank[b].u_accum.b_valid_reg) &&
                      (!u_dut.g_bank[b].u_accum.c_itot_reg || u_dut.g_bank[b].u_accum.c_valid_reg) &&
                      (!u_dut.g_bank[b].u_accum.d_itot_reg || u_dut.g_bank[b].u_accum.d_valid_reg) &&
                      (!u_dut.g_bank[b].u_accum.e_itot_reg || u_dut.g_bank[b].u_accum.e_valid_reg)));
    h_imp_not_itot :
    assert property (@(posedge clk) !rst_n || !u_dut.g_bank[b].upd_imp_reg || !u_dut.g_bank[b].upd_itot_reg);
    h_credits_held :
    assert property (@(posedge clk) !rst_n ||
                     credits_reg[b] == open_reg[b] + held_count[b] + bank_itot);
    h_credit_bound :
    assert property (@(posedge clk) !rst_n || int'(credits_reg[b]) <= CREDITS);
    h_owed :
    assert property (@(posedge clk) !rst_n || owed_reg[b] == held_count[b] + bank_itot);
    h_potential :
    assert property (@(posedge clk) !rst_n || int'(count) + int'(open_reg[b]) + int'(held_count[b]) +
                     int'(imp_held[b]) <= QUEUE_BOUND);
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_hint_pipe
    h_held_onehot :
    assert property (@(posedge clk) !rst_n || !u_dut.held_valid[p] ||
                     (u_dut.held_bank[p*NUM_BANKS+:NUM_BANKS] != '0 &&
                      (u_dut.held_bank[p*NUM_BANKS+:NUM_BANKS] &
                       (u_dut.held_bank[p*NUM_BANKS+:NUM_BANKS] - 1'b1)) == '0));
  end

  h_imp_alone :
  assert property (@(posedge clk) !rst_n || !u_dut.imp_held_valid_reg ||
                   (u_dut.held_valid == '0 && open_reg == '0));
  h_imp_onehot :
  assert property (@(posedge clk) !rst_n || !u_dut.imp_held_valid_reg ||
                   (u_dut.imp_held_bank_reg != '0 &&
                    (u_dut.imp_held_bank_reg & (u_dut.imp_held_bank_reg - 1'b1)) == '0));

  // ==========================================================================
  // Properties
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [QUEUE_CNT_W-1:0] count;

    assign count = u_dut.g_bank[b].u_queue.count_reg;

    // The queue never refuses a contribution and stays within its bound
    a_queue_no_overflow :
    assert property (@(posedge clk) !rst_n || j_hit[b] == '0 || u_dut.bank_queue_ready[b]);
    a_queue_bound :
    assert property (@(posedge clk) !rst_n || int'(count) <= QUEUE_BOUND);

    // Every contribution, i total and import add taken for the bank is in its
    // queue or hold until it enters the accumulator, once
    a_conserved :
    assert property (@(posedge clk) !rst_n ||
                     int'(waiting_reg[b]) == int'(count) + int'(held_count[b]) + int'(imp_held[b]));

    // Credits come back only for i totals, never for an import add
    a_credit_owed :
    assert property (@(posedge clk) !rst_n || !credit_return[b] || owed_reg[b] != '0);

    c_queue_full_bound :
    cover property (@(posedge clk) rst_n && int'(count) == QUEUE_BOUND);
    c_imp_add :
    cover property (@(posedge clk) rst_n && u_dut.g_bank[b].imp_grant);
  end

  // An import add is taken the cycle after it is offered, so imports run at
  // one add per cycle
  a_imp_at_once :
  assert property (@(posedge clk) !rst_n || !u_dut.imp_held_valid_reg || u_dut.imp_taken);
  a_imp_ready :
  assert property (@(posedge clk) !rst_n || !run_reg || imp_ready);

  c_imp_back_to_back :
  cover property (@(posedge clk) rst_n && imp_wait_reg == 1'b0 && imp_valid && imp_ready &&
                  u_dut.imp_held_valid_reg);
  c_run_after_import :
  cover property (@(posedge clk) rst_n && j_valid != '0 && imp_held_prev_reg);

endmodule
