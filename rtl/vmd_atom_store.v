// ============================================================================
// vmd_atom_store.v : banked atom records with gather crossbar
// ============================================================================

module vmd_atom_store (
    clk,
    rst_n,
    atom_wr_valid,
    atom_wr_index,
    atom_wr_mask,
    atom_wr_data,
    gather_valid,
    gather_row,
    gather_pipe,
    pipe_rec,
    bld_rd_valid,
    bld_rd_row,
    bank_pos,
    spr_rd_valid,
    spr_rd_row,
    bank_rec
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;
  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam integer GROUP_MASK = (NUM_BANKS - 1) & ~(RECS_PER_BEAT - 1);

  input wire clk;
  input wire rst_n;

  // Load writes
  input wire atom_wr_valid;
  input wire [ATOM_W-1:0] atom_wr_index;
  input wire [RECS_PER_BEAT-1:0] atom_wr_mask;
  input wire [BEAT_W-1:0] atom_wr_data;

  // Gather grants and records
  input wire [NUM_BANKS-1:0] gather_valid;
  input wire [NUM_BANKS*ROW_W-1:0] gather_row;
  input wire [NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe;
  output wire [NUM_PIPES*REC_W-1:0] pipe_rec;

  // List builder reads and raw bank positions
  input wire [NUM_BANKS-1:0] bld_rd_valid;
  input wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;
  output wire [NUM_BANKS*3*POS_W-1:0] bank_pos;

  // Spread reads and raw bank records
  input wire [NUM_BANKS-1:0] spr_rd_valid;
  input wire [NUM_BANKS*ROW_W-1:0] spr_rd_row;
  output wire [NUM_BANKS*REC_W-1:0] bank_rec;

  // ==========================================================================
  // Load write decode
  // ==========================================================================

  // In the small build the top index bits are always zero, because the engine
  // keeps every load below the store's capacity.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ATOM_W-1:0] write_index = atom_wr_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_IDX_W-1:0] write_base = write_index[BANK_IDX_W-1:0];
  wire [ROW_W-1:0] write_row = write_index[BANK_IDX_W+:ROW_W];

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [NUM_BANKS*REC_W-1:0] bank_rdata;
  reg [NUM_BANKS-1:0] read_valid_reg;
  reg [NUM_BANKS*PIPE_IDX_W-1:0] read_pipe_reg;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam integer BANK_GROUP = b & GROUP_MASK;
      localparam SLOT = b % RECS_PER_BEAT;

      // Loads, gathers, builder and spread reads never share a bank cycle.
      // Should they meet, the write wins, then the builder, then the gather.
      wire bank_write = atom_wr_valid && atom_wr_mask[SLOT] &&
          ((write_base & GROUP_MASK[BANK_IDX_W-1:0]) == BANK_GROUP[BANK_IDX_W-1:0]);
      wire bank_en = bank_write || gather_valid[b] || bld_rd_valid[b] || spr_rd_valid[b];
      wire [ROW_W-1:0] read_row = bld_rd_valid[b] ? bld_rd_row[b*ROW_W+:ROW_W] :
          gather_valid[b] ? gather_row[b*ROW_W+:ROW_W] : spr_rd_row[b*ROW_W+:ROW_W];
      wire [ROW_W-1:0] bank_addr = bank_write ? write_row : read_row;

      vmd_ram_1rw #(
          .DEPTH (ROWS_PER_BANK),
          .WIDTH (REC_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(atom_wr_data[SLOT*REC_W+:REC_W]),
          .rdata(bank_rdata[b*REC_W+:REC_W])
      );

      // Positions straight from the RAM, the cycle after the read
      assign bank_pos[b*3*POS_W+:POS_W] = bank_rdata[b*REC_W+REC_X_LSB+:POS_W];
      assign bank_pos[b*3*POS_W+POS_W+:POS_W] = bank_rdata[b*REC_W+REC_Y_LSB+:POS_W];
      assign bank_pos[b*3*POS_W+2*POS_W+:POS_W] = bank_rdata[b*REC_W+REC_Z_LSB+:POS_W];
    end
  endgenerate

  assign bank_rec = bank_rdata;

  // Grant stage to read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      read_valid_reg <= gather_valid;
    end
    read_pipe_reg <= gather_pipe;
  end

  // ==========================================================================
  // Read crossbar
  // ==========================================================================

  // The scheduler grants each pipeline at most one bank per cycle, so an
  // AND-OR selection is enough.
  reg [NUM_PIPES*REC_W-1:0] pipe_rec_reg;
  reg [NUM_PIPES*REC_W-1:0] pipe_rec_next;
  integer pipe;
  integer bank;

  always @(*) begin
    pipe_rec_next = {NUM_PIPES * REC_W{1'b0}};
    for (pipe = 0; pipe < NUM_PIPES; pipe = pipe + 1) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        if (read_valid_reg[bank] && read_pipe_reg[bank*PIPE_IDX_W+:PIPE_IDX_W] == pipe[PIPE_IDX_W-1:0]) begin
          pipe_rec_next[pipe*REC_W+:REC_W] = pipe_rec_next[pipe*REC_W+:REC_W] |
              bank_rdata[bank*REC_W+:REC_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    pipe_rec_reg <= pipe_rec_next;
  end

  assign pipe_rec = pipe_rec_reg;

endmodule
