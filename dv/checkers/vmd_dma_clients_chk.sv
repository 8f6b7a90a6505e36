// ============================================================================
// vmd_dma_clients_chk.sv : DMA client buffers and load unpackers
// ============================================================================

module vmd_dma_clients_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        drain,
    input logic        beat_desc,
    input logic        beat_list,
    input logic        beat_table,
    input logic        beat_type,
    input logic        beat_hidx,
    input logic        beat_hrec,
    input logic        beat_brd,
    input logic        desc_buf_ready,
    input logic        list_buf_ready,
    input logic        hidx_buf_ready,
    input logic        hrec_buf_ready,
    input logic        brd_buf_ready,
    input logic [ 1:0] hidx_buf_count,
    input logic [ 1:0] hrec_buf_count,
    input logic [ 1:0] brd_buf_count,
    input logic        aload_accept,
    input logic        tload_accept,
    input logic        yload_accept,
    input logic        atom_wr_valid,
    input logic [13:0] atom_wr_index,
    input logic [ 3:0] atom_wr_mask,
    input logic        aload_done,
    input logic        table_wr_valid,
    input logic [ 7:0] table_wr_seg,
    input logic        tload_done,
    input logic        type_wr_valid,
    input logic [11:0] type_wr_index,
    input logic        yload_done,
    input logic [ 1:0] table_hold_reg,
    input logic [ 3:0] type_hold_reg
);

  localparam TYPES_PER_BEAT = 8;

  // Last write of each loader since its job started
  logic        atom_seen;
  logic [13:0] atom_prev;
  logic [ 3:0] atom_prev_mask;
  logic        table_seen;
  logic [ 7:0] table_prev;
  logic        type_seen;
  logic [11:0] type_prev;

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      atom_seen  <= 1'b0;
      table_seen <= 1'b0;
      type_seen  <= 1'b0;
    end else begin
      if (aload_accept) atom_seen <= 1'b0;
      else if (atom_wr_valid) atom_seen <= 1'b1;
      if (tload_accept) table_seen <= 1'b0;
      else if (table_wr_valid) table_seen <= 1'b1;
      if (yload_accept) type_seen <= 1'b0;
      else if (type_wr_valid) type_seen <= 1'b1;
    end
    if (atom_wr_valid) begin
      atom_prev      <= atom_wr_index;
      atom_prev_mask <= atom_wr_mask;
    end
    if (table_wr_valid) table_prev <= table_wr_seg;
    if (type_wr_valid) type_prev <= type_wr_index;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Buffers and holds
  // ==========================================================================

  // The take signals leave room for every beat read from the landing RAM.
  a_desc_room :
  assert property (beat_desc |-> desc_buf_ready);
  a_list_room :
  assert property (beat_list |-> list_buf_ready);
  a_hidx_room :
  assert property (beat_hidx |-> hidx_buf_ready);
  a_hrec_room :
  assert property (beat_hrec |-> hrec_buf_ready);
  a_brd_room :
  assert property (beat_brd |-> brd_buf_ready);

  // A drain empties the import and builder buffers at once.
  a_import_drain_clear :
  assert property (drain |=> hidx_buf_count == 2'd0 && hrec_buf_count == 2'd0 &&
      brd_buf_count == 2'd0);

  // A landed beat never overwrites segments or entries not yet written.
  a_table_hold :
  assert property (beat_table |-> table_hold_reg <= 2'd1);
  a_type_hold :
  assert property (beat_type |-> type_hold_reg <= 4'd1);
  a_table_hold_range :
  assert property (table_hold_reg <= 2'd2);
  a_type_hold_range :
  assert property (type_hold_reg <= TYPES_PER_BEAT);

  // ==========================================================================
  // Load write sequences
  // ==========================================================================

  a_atom_first :
  assert property (atom_wr_valid && !atom_seen |-> atom_wr_index == 14'd0);
  a_atom_next :
  assert property (atom_wr_valid && atom_seen |->
      atom_wr_index == atom_prev + 14'd4 && atom_prev_mask == 4'b1111);
  a_table_first :
  assert property (table_wr_valid && !table_seen |-> table_wr_seg == 8'd0);
  a_table_next :
  assert property (table_wr_valid && table_seen |-> table_wr_seg == table_prev + 8'd1);
  a_table_done :
  assert property (table_wr_valid && table_wr_seg == 8'd255 |=> tload_done || drain);
  a_type_first :
  assert property (type_wr_valid && !type_seen |-> type_wr_index == 12'd0);
  a_type_next :
  assert property (type_wr_valid && type_seen |-> type_wr_index == type_prev + 12'd1);

  // Completions come right after the last write.
  a_aload_done_after_write :
  assert property (aload_done |-> $past(atom_wr_valid) || $past(aload_accept));
  a_tload_done_after_write :
  assert property (tload_done |-> $past(table_wr_valid) && $past(table_wr_seg) == 8'd255);
  a_yload_done_after_write :
  assert property (yload_done |-> $past(type_wr_valid) || $past(yload_accept));

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_table_back_to_back :
  cover property (table_wr_valid [* 8]);
  c_type_back_to_back :
  cover property (type_wr_valid [* 16]);
  c_atom_partial :
  cover property (atom_wr_valid && atom_wr_mask != 4'b1111);

endmodule
