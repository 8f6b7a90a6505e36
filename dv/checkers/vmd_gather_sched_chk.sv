// ============================================================================
// vmd_gather_sched_chk.sv : assertions for the gather scheduler
// ============================================================================

module vmd_gather_sched_chk #(
    parameter NUM_PIPES = 4,
    parameter NUM_BANKS = 8
) (
    clk,
    rst_n,
    drain,
    gather_valid,
    gather_row,
    gather_pipe,
    issue_valid,
    issue_meta,
    sched_idle,
    tag_busy,
    tag_issue_done,
    bank_home,
    pipe_head,
    pipe_accept,
    pipe_is_i,
    pipe_resv_grant,
    evt_issue
);

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam WAIT_W = $clog2(NUM_PIPES + 1) + 1;

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic [NUM_BANKS-1:0] gather_valid;
  input logic [NUM_BANKS*ROW_W-1:0] gather_row;
  input logic [NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe;
  input logic [NUM_PIPES-1:0] issue_valid;
  input logic [NUM_PIPES*META_W-1:0] issue_meta;
  input logic sched_idle;
  input logic [1:0] tag_busy;
  input logic [1:0] tag_issue_done;
  input logic [NUM_BANKS-1:0] bank_home;
  input logic [NUM_PIPES*NUM_BANKS-1:0] pipe_head;
  input logic [NUM_PIPES*NUM_BANKS-1:0] pipe_accept;
  input logic [NUM_PIPES-1:0] pipe_is_i;
  input logic [NUM_PIPES*NUM_BANKS-1:0] pipe_resv_grant;
  input logic [NUM_PIPES-1:0] evt_issue;

  // Bank read of each pipeline, delayed to its issue
  logic [NUM_PIPES-1:0] read_valid;
  logic [NUM_PIPES-1:0][BANK_IDX_W-1:0] read_bank;
  logic [NUM_PIPES-1:0][ROW_W-1:0] read_row;
  logic [NUM_PIPES-1:0][$clog2(NUM_BANKS+1)-1:0] read_count;
  logic [GATHER_LAT-1:0][NUM_PIPES-1:0] hist_valid;
  logic [GATHER_LAT-1:0][NUM_PIPES-1:0][BANK_IDX_W-1:0] hist_bank;
  logic [GATHER_LAT-1:0][NUM_PIPES-1:0][ROW_W-1:0] hist_row;
  logic [NUM_PIPES-1:0][WAIT_W-1:0] head_wait;
  logic [NUM_PIPES-1:0][NUM_BANKS-1:0] held_reg;
  logic [NUM_BANKS-1:0][NUM_PIPES-1:0] bank_accept;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        bank_accept[b][p] = pipe_accept[p*NUM_BANKS+b];
      end
    end
  end

  // Credit reservation held by each pipeline, from the grants it was given
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (!rst_n || drain || (pipe_is_i[p] && pipe_accept[p*NUM_BANKS+:NUM_BANKS] != '0)) begin
        held_reg[p] <= '0;
      end else begin
        held_reg[p] <= held_reg[p] | pipe_resv_grant[p*NUM_BANKS+:NUM_BANKS];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      read_valid[p] = 1'b0;
      read_bank[p]  = '0;
      read_row[p]   = '0;
      read_count[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (gather_valid[b] && int'(gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]) == p) begin
          read_valid[p] = 1'b1;
          read_bank[p]  = BANK_IDX_W'(b);
          read_row[p]   = gather_row[b*ROW_W+:ROW_W];
          read_count[p] = read_count[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    hist_valid[0] <= rst_n ? read_valid : '0;
    hist_bank[0]  <= read_bank;
    hist_row[0]   <= read_row;
    for (int k = 1; k < GATHER_LAT; k++) begin
      hist_valid[k] <= rst_n ? hist_valid[k-1] : '0;
      hist_bank[k]  <= hist_bank[k-1];
      hist_row[k]   <= hist_row[k-1];
    end
  end

  // Cycles in which a pipeline's eligible oldest entry was not taken
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (!rst_n || drain || pipe_head[p*NUM_BANKS+:NUM_BANKS] == '0 ||
          pipe_accept[p*NUM_BANKS+:NUM_BANKS] == pipe_head[p*NUM_BANKS+:NUM_BANKS]) begin
        head_wait[p] <= '0;
      end else begin
        head_wait[p] <= head_wait[p] + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown({gather_valid, issue_valid, sched_idle, tag_busy, tag_issue_done}));

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    logic [META_W-1:0] meta;
    logic              bubble;
    logic [ATOM_W-1:0] atom;

    assign meta   = issue_meta[p*META_W+:META_W];
    assign bubble = meta[META_BUBBLE_BIT];
    assign atom   = meta[ENT_ATOM_LSB+:ATOM_W];

    // One bank read per pipeline, and its record's bank is the entry's bank
    a_one_read :
    assert property (int'(read_count[p]) <= 1);
    a_read_issued :
    assert property (hist_valid[GATHER_LAT-1][p] == (issue_valid[p] && !bubble));
    a_read_bank :
    assert property (issue_valid[p] && !bubble |->
        int'(hist_bank[GATHER_LAT-1][p]) == int'(atom) % NUM_BANKS &&
        int'(hist_row[GATHER_LAT-1][p]) == int'(atom) / NUM_BANKS);
    a_bubble_end :
    assert property (issue_valid[p] && bubble |-> meta[META_LIST_END_BIT] && !meta[ENT_IS_I_BIT]);
    a_bubble_drain :
    assert property (issue_valid[p] && bubble |-> $past(drain, GATHER_LAT + 1));

    // An i read spends the reservation of its own bank, and a pipeline holds
    // at most one
    a_resv_single :
    assert property (pipe_resv_grant[p*NUM_BANKS+:NUM_BANKS] != '0 |-> held_reg[p] == '0 && $onehot(
        pipe_resv_grant[p*NUM_BANKS+:NUM_BANKS]
    ));
    a_i_holds :
    assert property (pipe_is_i[p] && pipe_accept[p*NUM_BANKS+:NUM_BANKS] != '0 |->
        pipe_accept[p*NUM_BANKS+:NUM_BANKS] == held_reg[p]);

    // An eligible oldest entry is taken within NUM_PIPES cycles
    a_head_bound :
    assert property (int'(head_wait[p]) <= NUM_PIPES - 1);
    c_head_longest :
    cover property (int'(head_wait[p]) == NUM_PIPES - 1);
  end

  // One read per bank, by one pipeline
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_bank_accept_one :
    assert property ($onehot0(bank_accept[b]));
    a_read_pipe_range :
    assert property (gather_valid[b] |-> int'(gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]) < NUM_PIPES);
  end

  // Idle means every credit is home
  a_idle_credits :
  assert property (sched_idle |-> bank_home == '1);
  a_idle_no_issue :
  assert property (sched_idle |-> issue_valid == '0 && gather_valid == '0);
  a_pair_event :
  assert property ((evt_issue & ~(read_valid)) == 0);

  c_idle_after_drain :
  cover property (drain && sched_idle);

endmodule
