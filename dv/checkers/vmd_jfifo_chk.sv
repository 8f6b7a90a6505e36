// ============================================================================
// vmd_jfifo_chk.sv : assertions for the j FIFO of one pipeline
// ============================================================================

module vmd_jfifo_chk #(
    parameter ENT_W       = 20,
    parameter COLS        = 32,
    parameter DEPTH       = 256,
    parameter WINDOW      = 8,
    parameter COL_W       = 5,
    parameter PTR_W       = 8,
    parameter WR_CNT_W    = 6,
    parameter POP_W       = 4,
    parameter JFIFO_CNT_W = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    wr_offer,
    input logic                    wr_valid,
    input logic [    WR_CNT_W-1:0] wr_count,
    input logic [  COLS*ENT_W-1:0] wr_data,
    input logic [       COL_W-1:0] tail_col,
    input logic [       POP_W-1:0] pop,
    input logic [ JFIFO_CNT_W-1:0] count,
    input logic [WINDOW*ENT_W-1:0] head,
    input logic [       PTR_W-1:0] head_reg,
    input logic [       PTR_W-1:0] tail_reg
);

  // Shadow of the FIFO contents in order, with its size and first entries
  // registered for the assertions at the next edge
  logic [ENT_W-1:0] shadow[$];
  int               column;
  logic             settled;
  int               shadow_size;
  logic [ENT_W-1:0] shadow_head[WINDOW];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow.delete();
      settled <= 1'b0;
    end else begin
      for (int k = 0; k < int'(pop) && shadow.size() > 0; k++) begin
        void'(shadow.pop_front());
      end
      if (wr_valid) begin
        for (int k = 0; k < int'(wr_count); k++) begin
          column = (int'(tail_col) + k) % COLS;
          shadow.push_back(wr_data[column*ENT_W+:ENT_W]);
        end
      end
      settled <= 1'b1;
    end
    shadow_size <= shadow.size();
    for (int k = 0; k < WINDOW; k++) begin
      shadow_head[k] <= k < shadow.size() ? shadow[k] : '0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count and head entries against the shadow
  a_shadow_size :
  assert property (settled |-> int'(count) == shadow_size)
  else $error("vmd_jfifo: count %0d, %0d entries written and not popped", count, shadow_size);
  for (genvar k = 0; k < WINDOW; k++) begin : g_head
    a_head_entry :
    assert property (settled && k < shadow_size |-> head[k*ENT_W+:ENT_W] == shadow_head[k])
    else $error("vmd_jfifo: head %0d is %h, %h expected", k, head[k*ENT_W+:ENT_W], shadow_head[k]);
  end

  // Reset and clear
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> count == 0);
  a_clear_empty :
  assert property (clear |=> count == 0);

  // Bounds
  a_count_known :
  assert property (!$isunknown(count));
  a_count_range :
  assert property (int'(count) <= DEPTH);
  a_pop_held :
  assert property (int'(pop) <= int'(count) && int'(pop) <= WINDOW);
  a_write_room :
  assert property (wr_valid |-> int'(count) + int'(wr_count) <= DEPTH);
  a_write_offered :
  assert property (wr_valid |-> wr_offer);
  a_offer_room :
  assert property (wr_offer |-> int'(count) + int'(wr_count) <= DEPTH);
  a_write_width :
  assert property (wr_valid |-> wr_count != 0 && int'(wr_count) <= COLS);
  a_pointers :
  assert property ((tail_reg - head_reg) == count[PTR_W-1:0]);
  a_count_step :
  assert property (!clear |=> int'(count) ==
      $past(int'(count) + (wr_valid ? int'(wr_count) : 0) - int'(pop)));

  // Coverage
  c_full :
  cover property (int'(count) == DEPTH);
  c_wrap_write :
  cover property (wr_valid && int'(tail_col) + int'(wr_count) > COLS);
  c_pop_write :
  cover property (wr_valid && pop != 0);

endmodule
