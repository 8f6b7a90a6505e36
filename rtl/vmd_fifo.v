// ============================================================================
// vmd_fifo.v : synchronous FIFO in flops
// ============================================================================

module vmd_fifo (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter CNT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // Write side
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;

  // Read side
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam PTR_ROWS = 1 << PTR_W;
  localparam integer LAST_SLOT = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;

  reg  [WIDTH-1:0] slot_reg                                  [0:DEPTH-1];
  reg  [PTR_W-1:0] head_reg;
  reg  [PTR_W-1:0] head_next;
  reg  [PTR_W-1:0] tail_reg;
  reg  [PTR_W-1:0] tail_next;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  reg              in_ready_reg;
  reg              out_valid_reg;

  // A clear in the same cycle as a write drops the written word.
  wire             push = in_valid && in_ready_reg && !clear;
  wire             pop = out_valid_reg && out_ready;

  // Pointers and count
  always @(*) begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (clear) begin
      head_next  = {PTR_W{1'b0}};
      tail_next  = {PTR_W{1'b0}};
      count_next = {CNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_next = (tail_reg == LAST_SLOT[PTR_W-1:0]) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_next = (head_reg == LAST_SLOT[PTR_W-1:0]) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      if (push && !pop) begin
        count_next = count_reg + 1'b1;
      end else if (pop && !push) begin
        count_next = count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {PTR_W{1'b0}};
      tail_reg      <= {PTR_W{1'b0}};
      count_reg     <= {CNT_W{1'b0}};
      in_ready_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      head_reg      <= head_next;
      tail_reg      <= tail_next;
      count_reg     <= count_next;
      in_ready_reg  <= (count_next != FULL_COUNT[CNT_W-1:0]);
      out_valid_reg <= (count_next != {CNT_W{1'b0}});
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      slot_reg[tail_reg] <= in_data;
    end
  end

  // Read view over the whole pointer range. The pointers wrap at DEPTH, and
  // the rows past it read zero so that no read can pass the end of the array.
  wire [WIDTH-1:0] slot_read[0:PTR_ROWS-1];

  genvar row;
  generate
    for (row = 0; row < PTR_ROWS; row = row + 1) begin : g_read
      if (row < DEPTH) begin : g_slot
        assign slot_read[row] = slot_reg[row];
      end else begin : g_pad
        assign slot_read[row] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  // Flags are low while in reset and ready stays low one cycle after it, so no
  // transfer is taken while the FIFO is in reset.
  assign in_ready  = in_ready_reg && rst_n;
  assign out_valid = out_valid_reg && rst_n;
  assign out_data  = slot_read[head_reg];
  assign count     = count_reg;

endmodule
