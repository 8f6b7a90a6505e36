// ============================================================================
// vmd_gather_sched_bank_chk.sv : assertions for one scheduler bank
// ============================================================================

module vmd_gather_sched_bank_chk #(
    parameter NUM_PIPES = 4
) (
    clk,
    rst_n,
    drain,
    req,
    req_head,
    candidates,
    grant,
    accept,
    accept_i,
    resv_req,
    resv_grant,
    resv_valid,
    credit_return,
    credits_home,
    home_reg,
    reserved_reg,
    gather_valid
);

  `include "vmd_defs.vh"

  localparam WAIT_W = $clog2(NUM_PIPES + 1) + 1;

  input logic clk;
  input logic rst_n;
  input logic drain;
  input logic [NUM_PIPES-1:0] req;
  input logic [NUM_PIPES-1:0] req_head;
  input logic [NUM_PIPES-1:0] candidates;
  input logic [NUM_PIPES-1:0] grant;
  input logic accept;
  input logic accept_i;
  input logic [NUM_PIPES-1:0] resv_req;
  input logic [NUM_PIPES-1:0] resv_grant;
  input logic resv_valid;
  input logic credit_return;
  input logic credits_home;
  input logic [CREDIT_W-1:0] home_reg;
  input logic [CREDIT_W-1:0] reserved_reg;
  input logic gather_valid;

  // Credits held by lists, counted from i reads and returns alone
  logic [CREDIT_W-1:0] taken;
  logic [  WAIT_W-1:0] resv_wait[NUM_PIPES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      taken <= taken + CREDIT_W'(accept && accept_i) - CREDIT_W'(credit_return);
    end
  end

  // Reservations given to other pipelines while one waits
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (!rst_n || !resv_req[p] || resv_grant[p] || drain) begin
        resv_wait[p] <= '0;
      end else if (resv_valid) begin
        resv_wait[p] <= resv_wait[p] + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grant
  a_known :
  assert property (!$isunknown({grant, gather_valid, home_reg, reserved_reg}));
  a_grant_one :
  assert property ($onehot0(grant));
  a_grant_requested :
  assert property ((grant & ~req) == 0);
  a_head_requested :
  assert property ((req_head & ~req) == 0);
  a_grant_candidate :
  assert property ((grant & ~candidates) == 0);
  a_grant_any :
  assert property (req != 0 |-> grant != 0);
  a_head_first :
  assert property (req_head != 0 |-> (grant & req_head) != 0);
  a_accept_granted :
  assert property (accept |-> grant != 0);
  a_head_accepted :
  assert property ((grant & req_head) != 0 && !drain |-> accept);
  a_drain_no_accept :
  assert property (drain |-> !accept);
  a_read_is_accept :
  assert property (gather_valid == $past(accept));

  // Credits: conserved, taken only by i reads and returned only when taken
  a_home_range :
  assert property (int'(home_reg) <= CREDITS);
  a_reserved_range :
  assert property (int'(reserved_reg) <= CREDITS);
  a_credit_sum :
  assert property (int'(home_reg) + int'(reserved_reg) + int'(taken) == CREDITS);
  a_taken_range :
  assert property (int'(taken) <= CREDITS);
  a_return_taken :
  assert property (credit_return |-> taken != 0);
  a_i_reserved :
  assert property (accept && accept_i |-> reserved_reg != 0);
  a_resv_home :
  assert property (resv_valid |-> home_reg != 0);
  a_resv_one :
  assert property ($onehot0(resv_grant) && (resv_grant & ~resv_req) == 0);
  a_resv_valid :
  assert property (resv_valid == (resv_grant != 0));
  a_drain_release :
  assert property (drain |=> reserved_reg == 0);
  a_home_flag :
  assert property (credits_home == (int'(home_reg) == CREDITS));

  // A waiting i read gets a credit before every other pipeline has had one
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_fair
    a_resv_bound :
    assert property (int'(resv_wait[p]) <= NUM_PIPES - 1);
  end

  // Coverage
  c_no_credit :
  cover property (home_reg == 0 && resv_req != 0);
  c_head_contended :
  cover property (!$onehot0(req_head));
  c_refused :
  cover property (grant != 0 && !accept);

endmodule
