// ============================================================================
// vmd_gather_sched_bank.v : bank grant, credit reservation and credits
// ============================================================================

module vmd_gather_sched_bank (
    clk,
    rst_n,
    drain,
    req,
    req_head,
    grant,
    accept,
    accept_i,
    pipe_row,
    resv_req,
    resv_grant,
    credit_return,
    credits_home,
    gather_valid,
    gather_row,
    gather_pipe
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDITS;

  input wire clk;
  input wire rst_n;
  input wire drain;

  // Allocation
  input wire [NUM_PIPES-1:0] req;
  input wire [NUM_PIPES-1:0] req_head;
  output wire [NUM_PIPES-1:0] grant;
  input wire accept;
  input wire accept_i;
  input wire [NUM_PIPES*ROW_W-1:0] pipe_row;

  // Credits
  input wire [NUM_PIPES-1:0] resv_req;
  output wire [NUM_PIPES-1:0] resv_grant;
  input wire credit_return;
  output wire credits_home;

  // Bank read
  output reg gather_valid;
  output reg [ROW_W-1:0] gather_row;
  output reg [PIPE_IDX_W-1:0] gather_pipe;

  // ==========================================================================
  // Grant
  // ==========================================================================
  // Pipelines whose oldest eligible entry is for this bank go first. Such a
  // grant is always accepted, which bounds the wait of every oldest entry.
  wire [NUM_PIPES-1:0] candidates = (req_head != {NUM_PIPES{1'b0}}) ? req_head : req;
  wire [PIPE_IDX_W-1:0] grant_idx;
  // The accept already says whether the grant was taken.
  /* verilator lint_off UNUSEDSIGNAL */
  wire grant_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_rr_arb #(
      .N    (NUM_PIPES),
      .IDX_W(PIPE_IDX_W)
  ) u_grant_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidates),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid),
      .accept     (accept)
  );

  reg [ROW_W-1:0] row_select;
  integer p;

  always @(*) begin
    row_select = {ROW_W{1'b0}};
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      if (grant[p]) begin
        row_select = row_select | pipe_row[p*ROW_W+:ROW_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
    end else begin
      gather_valid <= accept;
    end
  end

  always @(posedge clk) begin
    gather_row  <= row_select;
    gather_pipe <= grant_idx;
  end

  // ==========================================================================
  // Credit reservation
  // ==========================================================================
  reg  [  CREDIT_W-1:0] home_reg;
  reg  [  CREDIT_W-1:0] home_next;
  reg  [  CREDIT_W-1:0] reserved_reg;
  reg  [  CREDIT_W-1:0] reserved_next;

  // A drain stops the pointer instead of the requests, which keeps the drain
  // off the round-robin pick. The counts below ignore a reservation in a
  // drain, and so do the windows.
  wire                  resv_open = (home_reg != {CREDIT_W{1'b0}});
  // The reservation goes out as a one-hot grant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PIPE_IDX_W-1:0] resv_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  resv_valid;

  vmd_rr_arb #(
      .N    (NUM_PIPES),
      .IDX_W(PIPE_IDX_W)
  ) u_resv_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (resv_req & {NUM_PIPES{resv_open}}),
      .grant      (resv_grant),
      .grant_idx  (resv_idx),
      .grant_valid(resv_valid),
      .accept     (!drain)
  );

  // ==========================================================================
  // Credits
  // ==========================================================================
  // A drain releases every reservation, because the windows that held them
  // are emptied.
  wire i_taken = accept && accept_i;

  always @(*) begin
    if (drain) begin
      home_next     = home_reg + reserved_reg + {{(CREDIT_W - 1) {1'b0}}, credit_return};
      reserved_next = {CREDIT_W{1'b0}};
    end else begin
      home_next = home_reg + {{(CREDIT_W - 1) {1'b0}}, credit_return} - {{(CREDIT_W - 1) {1'b0}}, resv_valid};
      reserved_next = reserved_reg + {{(CREDIT_W - 1) {1'b0}}, resv_valid} - {{(CREDIT_W - 1) {1'b0}}, i_taken};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      home_reg     <= CREDIT_FULL;
      reserved_reg <= {CREDIT_W{1'b0}};
    end else begin
      home_reg     <= home_next;
      reserved_reg <= reserved_next;
    end
  end

  assign credits_home = (home_reg == CREDIT_FULL);

endmodule
