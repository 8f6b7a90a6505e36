// ============================================================================
// vmd_rr_arb.v : round-robin arbiter with accept-gated pointer
// ============================================================================

module vmd_rr_arb (
    clk,
    rst_n,
    req,
    grant,
    grant_idx,
    grant_valid,
    accept
);

  parameter N = 4;
  parameter IDX_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  output wire [N-1:0] grant;
  output wire [IDX_W-1:0] grant_idx;
  output wire grant_valid;
  input wire accept;

  localparam integer LAST_IDX = N - 1;

  reg     [IDX_W-1:0] pointer_reg;
  reg     [IDX_W-1:0] pointer_next;
  reg     [    N-1:0] upper_mask;
  reg     [IDX_W-1:0] grant_idx_value;

  wire    [    N-1:0] upper_req;
  wire    [    N-1:0] candidates;

  integer             i;

  // Requesters at or after the pointer
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      upper_mask[i] = (i[IDX_W-1:0] >= pointer_reg);
    end
  end

  assign upper_req   = req & upper_mask;
  assign candidates  = (|upper_req) ? upper_req : req;

  // Lowest set bit of the candidates
  assign grant       = candidates & (~candidates + 1'b1);
  assign grant_valid = |req;

  always @(*) begin
    grant_idx_value = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx_value = grant_idx_value | i[IDX_W-1:0];
      end
    end
  end

  assign grant_idx = grant_idx_value;

  // Pointer moves only on an accepted grant
  always @(*) begin
    pointer_next = pointer_reg;
    if (grant_valid && accept) begin
      pointer_next = (grant_idx_value == LAST_IDX[IDX_W-1:0]) ? {IDX_W{1'b0}} : grant_idx_value + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {IDX_W{1'b0}};
    end else begin
      pointer_reg <= pointer_next;
    end
  end

endmodule
