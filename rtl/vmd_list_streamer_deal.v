// ============================================================================
// vmd_list_streamer_deal.v : FIFO claims and emptiest-pipeline choice
// ============================================================================

module vmd_list_streamer_deal (
    clk,
    rst_n,
    drain,
    fifo_pop,
    write_valid,
    write_pipe,
    write_count,
    deal_valid,
    room,
    best_pipe,
    best_room,
    best_ltag
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam WR_CNT_W = $clog2(JFIFO_WR_MAX + 1);
  localparam [JFIFO_CNT_W-1:0] ROOM_LIMIT = JFIFO_DEPTH - JFIFO_WR_MAX;

  input wire clk;
  input wire rst_n;
  input wire drain;

  // FIFO traffic
  input wire [NUM_PIPES*POP_W-1:0] fifo_pop;
  input wire write_valid;
  input wire [PIPE_IDX_W-1:0] write_pipe;
  input wire [WR_CNT_W-1:0] write_count;
  input wire deal_valid;

  // Choice
  output reg [NUM_PIPES-1:0] room;
  output wire [PIPE_IDX_W-1:0] best_pipe;
  output wire best_room;
  output wire best_ltag;

  // ==========================================================================
  // Claims and list parity
  // ==========================================================================
  // A claim counts the entries a FIFO holds plus the segment on its way into
  // it, so that the next list sees the segment dealt one cycle earlier. Pops
  // of the same cycle are left out of the choice and the room test.
  reg     [NUM_PIPES*JFIFO_CNT_W-1:0] claim_reg;
  reg     [NUM_PIPES*JFIFO_CNT_W-1:0] claim_next;
  reg     [            NUM_PIPES-1:0] parity_reg;
  reg     [          JFIFO_CNT_W-1:0] claim_popped;
  reg     [            NUM_PIPES-1:0] write_match;
  integer                             p;

  // The pops come from the scheduler late in the cycle, and the dealt pipe
  // comes from the compare below. Both sums are formed ahead of the choice,
  // so that each of them only selects at the end.
  always @(*) begin
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      claim_popped = claim_reg[p*JFIFO_CNT_W+:JFIFO_CNT_W] -
          {{(JFIFO_CNT_W - POP_W) {1'b0}}, fifo_pop[p*POP_W+:POP_W]};
      write_match[p] = write_valid && (write_pipe == p[PIPE_IDX_W-1:0]);
      claim_next[p*JFIFO_CNT_W+:JFIFO_CNT_W] = write_match[p] ?
          claim_popped + {{(JFIFO_CNT_W - WR_CNT_W) {1'b0}}, write_count} : claim_popped;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      claim_reg  <= {(NUM_PIPES * JFIFO_CNT_W) {1'b0}};
      parity_reg <= {NUM_PIPES{1'b0}};
    end else begin
      claim_reg <= claim_next;
      for (p = 0; p < NUM_PIPES; p = p + 1) begin
        if (deal_valid && write_pipe == p[PIPE_IDX_W-1:0]) begin
          parity_reg[p] <= !parity_reg[p];
        end
      end
    end
  end

  // A segment waits until its FIFO has room for the longest segment, which
  // keeps the segment's own length off the room test.
  always @(*) begin
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      room[p] = claim_reg[p*JFIFO_CNT_W+:JFIFO_CNT_W] <= ROOM_LIMIT;
    end
  end

  // ==========================================================================
  // Fewest claimed entries, lowest index on a tie
  // ==========================================================================
  // Every pair of claims is compared at once, and a pipeline wins when it
  // beats every other one. One compare and a wide AND are much shorter than
  // a tree of compares and selects.
  reg     [NUM_PIPES*NUM_PIPES-1:0] beats;
  reg     [          NUM_PIPES-1:0] wins;
  reg     [         PIPE_IDX_W-1:0] best_index;
  integer                           q;

  // Entry p*NUM_PIPES+q, for p below q, is set when p wins against q
  always @(*) begin
    beats = {(NUM_PIPES * NUM_PIPES) {1'b0}};
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      for (q = p + 1; q < NUM_PIPES; q = q + 1) begin
        beats[p*NUM_PIPES+q] = claim_reg[p*JFIFO_CNT_W+:JFIFO_CNT_W] <=
            claim_reg[q*JFIFO_CNT_W+:JFIFO_CNT_W];
      end
    end
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      wins[p] = 1'b1;
      for (q = 0; q < NUM_PIPES; q = q + 1) begin
        if (q < p) begin
          wins[p] = wins[p] && !beats[q*NUM_PIPES+p];
        end else if (q > p) begin
          wins[p] = wins[p] && beats[p*NUM_PIPES+q];
        end
      end
    end
  end

  always @(*) begin
    best_index = {PIPE_IDX_W{1'b0}};
    for (p = 0; p < NUM_PIPES; p = p + 1) begin
      if (wins[p]) begin
        best_index = best_index | p[PIPE_IDX_W-1:0];
      end
    end
  end

  assign best_pipe = best_index;
  assign best_room = |(wins & room);
  assign best_ltag = |(wins & parity_reg);

endmodule
