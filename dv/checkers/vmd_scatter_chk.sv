// ============================================================================
// vmd_scatter_chk.sv : assertions for the scatter unit
// ============================================================================

module vmd_scatter_chk (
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
    sdata_valid,
    sdata_ready,
    sdata_data,
    sdata_strb,
    scatter_idle,
    held_valid,
    imp_held_valid,
    bank_itot_req,
    bank_itot_grant,
    bank_imp_req,
    bank_imp_grant,
    bank_queue_push,
    bank_queue_ready,
    bank_queue_count,
    bank_upd_valid,
    bank_upd_itot,
    bank_upd_imp,
    bank_store_rd,
    bank_store_row,
    out_push,
    out_fifo_ready
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam QUEUE_CNT_W = $clog2(SCATTER_QDEPTH + 1);
  localparam SWEEP_CYCLES = ROWS_PER_BANK;
  localparam HALF_STRB_W = STRB_W / 2;
  localparam [STRB_W-1:0] STRB_LOWER = {{HALF_STRB_W{1'b0}}, {HALF_STRB_W{1'b1}}};

  // Update register to the RAM write that returns its credit
  localparam CREDIT_LAT = 4;

  // Busy period bound of the queue with the arrival registered before service
  localparam QUEUE_BOUND = CREDITS + 1;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PIPES-1:0] j_valid;
  input logic [NUM_PIPES*CON_W-1:0] j_con;
  input logic [NUM_PIPES-1:0] itot_valid;
  input logic [NUM_PIPES-1:0] itot_ready;
  input logic [NUM_PIPES*CON_W-1:0] itot_con;
  input logic [NUM_BANKS-1:0] credit_return;
  input logic imp_valid;
  input logic imp_ready;
  input logic [CON_W-1:0] imp_con;
  input logic sweep_start;
  input logic sweep_busy;
  input logic store_start;
  input logic [ATOM_W-1:0] store_first;
  input logic [ATOM_CNT_W-1:0] store_count;
  input logic store_clear;
  input logic store_trailer;
  input logic store_busy;
  input logic sdata_valid;
  input logic sdata_ready;
  input logic [BEAT_W-1:0] sdata_data;
  input logic [STRB_W-1:0] sdata_strb;
  input logic scatter_idle;
  input logic [NUM_PIPES-1:0] held_valid;
  input logic imp_held_valid;
  input logic [NUM_BANKS*NUM_PIPES-1:0] bank_itot_req;
  input logic [NUM_BANKS*NUM_PIPES-1:0] bank_itot_grant;
  input logic [NUM_BANKS-1:0] bank_imp_req;
  input logic [NUM_BANKS-1:0] bank_imp_grant;
  input logic [NUM_BANKS-1:0] bank_queue_push;
  input logic [NUM_BANKS-1:0] bank_queue_ready;
  input logic [NUM_BANKS*QUEUE_CNT_W-1:0] bank_queue_count;
  input logic [NUM_BANKS-1:0] bank_upd_valid;
  input logic [NUM_BANKS-1:0] bank_upd_itot;
  input logic [NUM_BANKS-1:0] bank_upd_imp;
  input logic [NUM_BANKS-1:0] bank_store_rd;
  input logic [NUM_BANKS*ROW_W-1:0] bank_store_row;
  input logic out_push;
  input logic out_fifo_ready;

  // ==========================================================================
  // Bank decode of the inputs
  // ==========================================================================

  logic [NUM_PIPES-1:0] j_hit     [NUM_BANKS];
  logic [NUM_PIPES-1:0] itot_take [NUM_BANKS];
  logic [NUM_PIPES-1:0] itot_req  [NUM_BANKS];
  logic [NUM_PIPES-1:0] itot_grant[NUM_BANKS];
  logic [NUM_BANKS-1:0] grants_of [NUM_PIPES];
  logic [NUM_BANKS-1:0] reqs_of   [NUM_PIPES];
  logic [NUM_BANKS-1:0] imp_take;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      imp_take[bank] = imp_valid && imp_ready &&
          imp_con[CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(bank);
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        j_hit[bank][pipe] = j_valid[pipe] &&
            j_con[pipe*CON_W+CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(bank);
        itot_take[bank][pipe] = itot_valid[pipe] && itot_ready[pipe] &&
            itot_con[pipe*CON_W+CON_ATOM_LSB+:BANK_IDX_W] == BANK_IDX_W'(bank);
        itot_req[bank][pipe] = bank_itot_req[bank*NUM_PIPES+pipe];
        itot_grant[bank][pipe] = bank_itot_grant[bank*NUM_PIPES+pipe];
        grants_of[pipe][bank] = bank_itot_grant[bank*NUM_PIPES+pipe];
        reqs_of[pipe][bank] = bank_itot_req[bank*NUM_PIPES+pipe];
      end
    end
  end

  // ==========================================================================
  // Accounting
  // ==========================================================================

  // Per bank: i totals taken and not yet credited, and contributions that
  // arrived and have not yet entered the accumulator, held i totals and
  // import adds included. Import adds hold no credit.
  int pending_credit[NUM_BANKS];
  int since_reset;
  int waiting       [NUM_BANKS];
  int store_beats;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pending_credit[bank] <= 0;
        waiting[bank]        <= 0;
      end
      store_beats <= 0;
      since_reset <= 0;
    end else begin
      if (since_reset < CREDIT_LAT) since_reset <= since_reset + 1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pending_credit[bank] <= pending_credit[bank] + $countones(
            itot_take[bank]
        ) - int'(credit_return[bank]);
        waiting[bank] <= waiting[bank] + $countones(
            j_hit[bank]
        ) + $countones(
            itot_take[bank]
        ) + int'(imp_take[bank]) - int'(bank_upd_valid[bank]);
      end
      if (store_start && !store_busy) begin
        store_beats <= 0;
      end else if (sdata_valid && sdata_ready) begin
        store_beats <= store_beats + 1;
      end
    end
  end

  // Beats of the last store: records, and the trailer when asked for
  int   store_expected;
  int   store_records;
  int   store_atoms;
  logic store_with_trailer;

  always_ff @(posedge clk) begin
    if (store_start && !store_busy) begin
      store_expected     <= (int'(store_count) + 1) / 2 + int'(store_trailer);
      store_records      <= (int'(store_count) + 1) / 2;
      store_atoms        <= int'(store_count);
      store_with_trailer <= store_trailer;
    end
  end

  // Read-out order: each read takes atom a = first + 2k in one bank, and
  // a + 1 in the next bank (row one further past the last bank) while it is
  // below first + count.
  int read_atom;
  int read_end;
  logic [NUM_BANKS-1:0] read_expect_sel;
  logic read_rows_ok;

  always_ff @(posedge clk) begin
    if (store_start && !store_busy) begin
      read_atom <= int'(store_first);
      read_end  <= int'(store_first) + int'(store_count);
    end else if (bank_store_rd != '0) begin
      read_atom <= read_atom + 2;
    end
  end

  always_comb begin
    int upper_atom;
    upper_atom = read_atom + 1;
    read_expect_sel = '0;
    read_expect_sel[read_atom%NUM_BANKS] = 1'b1;
    if (upper_atom < read_end) read_expect_sel[upper_atom%NUM_BANKS] = 1'b1;
    read_rows_ok = int'(bank_store_row[(read_atom%NUM_BANKS)*ROW_W+:ROW_W]) == read_atom / NUM_BANKS;
    if (upper_atom < read_end &&
        int'(bank_store_row[(upper_atom%NUM_BANKS)*ROW_W+:ROW_W]) != upper_atom / NUM_BANKS) begin
      read_rows_ok = 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  default clocking cb @(posedge clk);
  endclocking

  // Nothing is offered or taken while in reset
  a_reset_quiet :
  assert property (!rst_n |-> !sdata_valid && itot_ready == '0 && !imp_ready);

  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown(
      {
        j_valid,
        itot_valid,
        itot_ready,
        imp_valid,
        imp_ready,
        credit_return,
        sweep_start,
        sweep_busy,
        store_start,
        store_busy,
        sdata_valid,
        scatter_idle
      }
  ));
  a_sdata_known :
  assert property (sdata_valid |-> !$isunknown({sdata_data, sdata_strb}));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam Q_LSB = bank * QUEUE_CNT_W;

    // Crossbar and queue
    a_one_j :
    assert property ($onehot0(j_hit[bank]));
    a_queue_no_overflow :
    assert property (bank_queue_push[bank] |-> bank_queue_ready[bank]);
    a_queue_bound :
    assert property (int'(bank_queue_count[Q_LSB+:QUEUE_CNT_W]) <= QUEUE_BOUND);
    a_queue_push :
    assert property (bank_queue_push[bank] == (j_hit[bank] != '0));

    // Held i totals are granted at once, ahead of queued contributions
    a_itot_granted :
    assert property (itot_req[bank] != '0 || bank_imp_req[bank] |-> $onehot(
        {bank_imp_grant[bank], itot_grant[bank]}
    ));
    a_itot_grant_req :
    assert property ((itot_grant[bank] & ~itot_req[bank]) == '0);
    a_itot_first :
    assert property (itot_req[bank] != '0 || bank_imp_req[bank] |=>
                         bank_upd_valid[bank] && (bank_upd_itot[bank] || bank_upd_imp[bank]));
    a_queue_served :
    assert property (itot_req[bank] == '0 && !bank_imp_req[bank] &&
                         bank_queue_count[Q_LSB+:QUEUE_CNT_W] != '0 |=>
                         bank_upd_valid[bank] && !bank_upd_itot[bank] && !bank_upd_imp[bank]);

    // The held import add shares the arbiter, and takes the bank at once
    // when no held i total competes
    a_imp_grant_req :
    assert property (bank_imp_grant[bank] |-> bank_imp_req[bank]);
    a_imp_grant_one :
    assert property (!(bank_imp_grant[bank] && itot_grant[bank] != '0));
    a_imp_uncontested :
    assert property (bank_imp_req[bank] && itot_req[bank] == '0 |-> bank_imp_grant[bank]);
    a_imp_update :
    assert property (bank_imp_grant[bank] |=> bank_upd_valid[bank] && bank_upd_imp[bank] &&
                         !bank_upd_itot[bank]);
    a_imp_update_only :
    assert property (bank_upd_imp[bank] |-> !bank_upd_itot[bank]);

    // Only a pipeline's i total returns a credit, when it is written
    a_credit_is_itot :
    assert property (since_reset >= CREDIT_LAT |-> credit_return[bank] == $past(
        bank_upd_valid[bank] && bank_upd_itot[bank], CREDIT_LAT
    ));

    // Credits and conservation
    a_credit_owed :
    assert property (credit_return[bank] |-> pending_credit[bank] > 0);
    a_credit_bound :
    assert property (pending_credit[bank] >= 0 && pending_credit[bank] <= CREDITS);
    a_waiting_bound :
    assert property (waiting[bank] >= 0 && waiting[bank] <= SCATTER_QDEPTH + NUM_PIPES + 1);
    a_idle_settled :
    assert property (scatter_idle |-> pending_credit[bank] == 0 && waiting[bank] == 0);

    c_queue_deep :
    cover property (int'(bank_queue_count[Q_LSB+:QUEUE_CNT_W]) == QUEUE_BOUND);
    c_itot_ahead :
    cover property (itot_req[bank] != '0 && bank_queue_count[Q_LSB+:QUEUE_CNT_W] != '0);
    c_itot_and_j :
    cover property (itot_req[bank] != '0 && j_hit[bank] != '0);
    c_itot_wait :
    cover property (!$onehot0(itot_req[bank]));
    c_imp_add :
    cover property (bank_imp_grant[bank]);
    c_imp_every_cycle :
    cover property (bank_imp_grant[bank] [* 4]);
  end

  // Import hold
  a_imp_offer_held :
  assert property (imp_valid && !imp_ready |=> imp_valid && $stable(imp_con));
  a_imp_ready_empty :
  assert property (rst_n && !imp_held_valid |-> imp_ready);
  a_imp_held_one_bank :
  assert property (imp_held_valid == $onehot(bank_imp_req) && $onehot0(bank_imp_req));
  a_imp_held_kept :
  assert property (imp_held_valid && bank_imp_grant == '0 |=> imp_held_valid);
  a_imp_ready_taken :
  assert property (imp_held_valid |-> imp_ready == (bank_imp_grant != '0));
  a_imp_load :
  assert property (imp_valid && imp_ready |=> imp_held_valid);
  a_idle_no_import :
  assert property (scatter_idle |-> !imp_held_valid);

  // Import adds hold no credit, so the queue bound rests on the engine
  // keeping runs out: while an add is offered, no contribution, i total or
  // held i total is present.
  a_import_exclusive :
  assert property (imp_valid |-> j_valid == '0 && itot_valid == '0 && held_valid == '0);

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    // A head has one atom, so one bank at most takes it
    a_one_bank :
    assert property ($onehot0(grants_of[pipe]));
    a_held_one_bank :
    assert property (held_valid[pipe] == $onehot(reqs_of[pipe]) && $onehot0(reqs_of[pipe]));
    a_held_kept :
    assert property (held_valid[pipe] && grants_of[pipe] == '0 |=> held_valid[pipe]);
    a_itot_held :
    assert property (itot_valid[pipe] && !itot_ready[pipe] |=> itot_valid[pipe] && $stable(
        itot_con[pipe*CON_W+:CON_W]
    ));
  end

  // Store and sweep never meet contributions
  a_store_start_idle :
  assert property (store_start |-> scatter_idle);
  a_sweep_start_idle :
  assert property (sweep_start |-> scatter_idle);
  a_store_no_traffic :
  assert property (store_start || store_busy |-> j_valid == '0 && itot_valid == '0);
  a_sweep_no_traffic :
  assert property (sweep_start || sweep_busy |-> j_valid == '0 && itot_valid == '0);
  a_store_count :
  assert property (store_start |-> int'(store_first) + int'(store_count) <= NUM_BANKS * ROWS_PER_BANK);
  a_store_records :
  assert property (store_start && !store_trailer |-> store_count != '0);

  // Sweep length
  a_sweep_length :
  assert property (sweep_start && !sweep_busy |=> sweep_busy [* SWEEP_CYCLES] ##1 !sweep_busy);

  // Store stream
  a_sdata_held :
  assert property (sdata_valid && !sdata_ready |=> sdata_valid && $stable(
      sdata_data
  ) && $stable(
      sdata_strb
  ));
  a_sdata_in_store :
  assert property (sdata_valid |-> store_busy);
  a_sdata_strobes :
  assert property (sdata_valid |-> sdata_strb == '1 || sdata_strb == STRB_LOWER);
  a_out_no_overflow :
  assert property (out_push |-> out_fifo_ready);
  a_store_beats :
  assert property (store_busy ##1 !store_busy |-> store_beats == store_expected);
  a_record_strobes :
  assert property (sdata_valid && store_beats < store_records |->
      sdata_strb == (2 * store_beats + 1 < store_atoms ? '1 : STRB_LOWER));
  a_trailer_strobes :
  assert property (sdata_valid && store_beats == store_records |-> store_with_trailer && sdata_strb == '1);
  a_records_end :
  assert property (sdata_valid && sdata_ready && !store_with_trailer && store_beats + 1 == store_records |=>
      !store_busy);

  // Read-out order
  a_read_in_store :
  assert property (bank_store_rd != '0 |-> store_busy);
  a_read_banks :
  assert property (bank_store_rd != '0 |-> bank_store_rd == read_expect_sel);
  a_read_rows :
  assert property (bank_store_rd != '0 |-> read_rows_ok);
  a_read_all :
  assert property (store_busy ##1 !store_busy |-> read_atom == read_end + store_atoms % 2);
  a_store_busy_rise :
  assert property (store_start && !store_busy |=> store_busy);
  a_idle_not_busy :
  assert property (scatter_idle |-> !store_busy && !sweep_busy);

  c_store_stall :
  cover property (sdata_valid && !sdata_ready);
  c_store_odd :
  cover property (store_start && store_count[0]);
  c_store_clear :
  cover property (store_start && store_clear);
  c_store_odd_first :
  cover property (store_start && store_first[0] && !store_trailer);
  c_export_odd_first_odd_count :
  cover property (store_start && store_first[0] && store_count[0] && !store_trailer);
  c_read_wrap :
  cover property (bank_store_rd[0] && bank_store_rd[NUM_BANKS-1]);
  c_sweep :
  cover property (sweep_start);

endmodule
