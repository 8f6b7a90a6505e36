// ============================================================================
// vmd_atom_store_chk.sv : assertions for the atom store
// ============================================================================

module vmd_atom_store_chk #(
    parameter NUM_PIPES  = 4,
    parameter NUM_BANKS  = 8,
    parameter PIPE_IDX_W = 2,
    parameter ATOM_W     = 14,
    parameter ROW_W      = 9,
    parameter RECS       = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            atom_wr_valid,
    input logic [              ATOM_W-1:0] atom_wr_index,
    input logic [                RECS-1:0] atom_wr_mask,
    input logic [           NUM_BANKS-1:0] gather_valid,
    input logic [     NUM_BANKS*ROW_W-1:0] gather_row,
    input logic [NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe,
    input logic [           NUM_BANKS-1:0] bld_rd_valid,
    input logic [     NUM_BANKS*ROW_W-1:0] bld_rd_row
);

  localparam CAPACITY = NUM_BANKS << ROW_W;

  initial begin
    a_banks_legal :
    assert (NUM_BANKS >= RECS && (NUM_BANKS & (NUM_BANKS - 1)) == 0)
    else
      $error(
          "vmd_atom_store: NUM_BANKS %0d is not a power of two of at least %0d", NUM_BANKS, RECS
      );
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Load writes
  a_write_known :
  assert property (!$isunknown(atom_wr_valid));
  a_write_fields_known :
  assert property (atom_wr_valid |-> !$isunknown({atom_wr_index, atom_wr_mask}));
  a_write_aligned :
  assert property (atom_wr_valid |-> atom_wr_index % RECS == 0);
  a_write_in_range :
  assert property (atom_wr_valid |-> int'(atom_wr_index) < CAPACITY);
  a_write_alone :
  assert property (atom_wr_valid |-> gather_valid == '0);

  // Gather grants
  a_gather_known :
  assert property (!$isunknown(gather_valid));
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_grant_known :
    assert property (gather_valid[b] |-> !$isunknown(
        {gather_row[b*ROW_W+:ROW_W], gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]}
    ));
    a_grant_pipe :
    assert property (gather_valid[b] |-> int'(gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]) < NUM_PIPES);
  end

  // At most one bank per pipeline and cycle
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    logic [NUM_BANKS-1:0] target;
    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        target[b] = gather_valid[b] && int'(gather_pipe[b*PIPE_IDX_W+:PIPE_IDX_W]) == p;
      end
    end
    a_one_bank :
    assert property ($onehot0(target));
  end

  // Builder reads, alone in their cycle
  a_build_known :
  assert property (!$isunknown(bld_rd_valid));
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_build
    a_build_row_known :
    assert property (bld_rd_valid[b] |-> !$isunknown(bld_rd_row[b*ROW_W+:ROW_W]));
  end
  a_build_alone :
  assert property (bld_rd_valid != '0 |-> gather_valid == '0 && !atom_wr_valid);

  c_load_partial :
  cover property (atom_wr_valid && atom_wr_mask != '1);
  c_all_banks :
  cover property (gather_valid == '1);
  c_build_all_banks :
  cover property (bld_rd_valid == '1);

endmodule
