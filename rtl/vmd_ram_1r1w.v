// ============================================================================
// vmd_ram_1r1w.v : one-read one-write RAM wrapper with macro tiling
// ============================================================================

// A read and a write of one address in the same cycle return the old word.
// Users that need the new word forward it around the RAM.
module vmd_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  parameter DEPTH = 512;
  parameter WIDTH = 147;
  parameter ADDR_W = 9;

  `include "vmd_ram_macros.vh"

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  // Word of the last read, from the mapping below
  wire [WIDTH-1:0] read_word;

  generate
    if (USE_MACROS) begin : g_macro

      // ======================================================================
      // Macro tiles
      // ======================================================================

      localparam SEL = best_macro(REGFILE_128X64, REGFILE_32X46);
      localparam TILE_DEPTH = macro_depth(SEL);
      localparam TILE_WIDTH = macro_width(SEL);
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam integer ROWS = macro_rows(SEL);
      localparam COLS = macro_cols(SEL);
      localparam SPILL_ROWS = DEPTH - ROWS * TILE_DEPTH > 0 ? DEPTH - ROWS * TILE_DEPTH : 0;
      localparam SLOTS = ROWS + (SPILL_ROWS > 0 ? 1 : 0);
      localparam SLOT_W = SLOTS > 1 ? $clog2(SLOTS) : 1;
      localparam SLOT_ROWS = 1 << SLOT_W;
      localparam BUS_W = COLS * TILE_WIDTH;
      localparam SPILL_AW = SPILL_ROWS > 1 ? $clog2(SPILL_ROWS) : 1;
      localparam SPILL_READ_ROWS = 1 << SPILL_AW;

      wire [ADDR_W+TILE_AW-1:0] rd_addr_wide = {{TILE_AW{1'b0}}, rd_addr};
      wire [ADDR_W+TILE_AW-1:0] wr_addr_wide = {{TILE_AW{1'b0}}, wr_addr};
      wire [       TILE_AW-1:0] rd_tile_addr = rd_addr_wide[TILE_AW-1:0];
      wire [       TILE_AW-1:0] wr_tile_addr = wr_addr_wide[TILE_AW-1:0];
      wire [        ADDR_W-1:0] rd_tile_row = rd_addr_wide[ADDR_W+TILE_AW-1:TILE_AW];
      wire [        ADDR_W-1:0] wr_tile_row = wr_addr_wide[ADDR_W+TILE_AW-1:TILE_AW];
      wire [         BUS_W-1:0] wdata_bus;
      wire [    TILE_WIDTH-1:0] full_mask = {TILE_WIDTH{1'b1}};

      reg  [        SLOT_W-1:0] read_slot_reg;

      assign wdata_bus[WIDTH-1:0] = wr_data;
      if (BUS_W > WIDTH) begin : g_wdata_pad
        assign wdata_bus[BUS_W-1:WIDTH] = {(BUS_W - WIDTH) {1'b0}};
      end

      // Read data of each slot, zero past the last one
      wire [BUS_W-1:0] slot_rdata[0:SLOT_ROWS-1];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ren = rd_en && (rd_tile_row == row);
        wire tile_wen = wr_en && (wr_tile_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = wdata_bus[col*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign slot_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          case (SEL)
            REGFILE_128X64: begin : g_m
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_tile_addr),
                  .rdata_out(tile_rd),
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_tile_addr),
                  .wdata_in (tile_wd),
                  .wmask_in (full_mask)
              );
            end
            REGFILE_64X64: begin : g_m
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_tile_addr),
                  .rdata_out(tile_rd),
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_tile_addr),
                  .wdata_in (tile_wd),
                  .wmask_in (full_mask)
              );
            end
            default:
            begin : g_m
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (rd_tile_addr),
                  .rdata_out(tile_rd),
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (wr_tile_addr),
                  .wdata_in (tile_wd),
                  .wmask_in (full_mask)
              );
            end
          endcase
        end
      end

      // Spill rows in flops
      if (SPILL_ROWS > 0) begin : g_spill
        reg [WIDTH-1:0] spill_reg[0:SPILL_ROWS-1];
        wire [WIDTH-1:0] spill_row_data[0:SPILL_READ_ROWS-1];
        reg [WIDTH-1:0] spill_rdata_reg;
        wire spill_read = rd_en && (rd_tile_row == ROWS[ADDR_W-1:0]);
        wire spill_write = wr_en && (wr_tile_row == ROWS[ADDR_W-1:0]);

        always @(posedge clk) begin
          if (spill_write) begin
            spill_reg[wr_tile_addr[SPILL_AW-1:0]] <= wr_data;
          end
          if (spill_read) begin
            spill_rdata_reg <= spill_row_data[rd_tile_addr[SPILL_AW-1:0]];
          end
        end

        // Read view of the spill rows, zero past the last one
        genvar spill_row;
        for (spill_row = 0; spill_row < SPILL_READ_ROWS; spill_row = spill_row + 1) begin : g_read
          if (spill_row < SPILL_ROWS) begin : g_spill_row
            assign spill_row_data[spill_row] = spill_reg[spill_row];
          end else begin : g_pad
            assign spill_row_data[spill_row] = {WIDTH{1'b0}};
          end
        end

        assign slot_rdata[ROWS][WIDTH-1:0] = spill_rdata_reg;
        if (BUS_W > WIDTH) begin : g_rdata_pad
          assign slot_rdata[ROWS][BUS_W-1:WIDTH] = {(BUS_W - WIDTH) {1'b0}};
        end
      end

      genvar slot;
      for (slot = SLOTS; slot < SLOT_ROWS; slot = slot + 1) begin : g_slot_pad
        assign slot_rdata[slot] = {BUS_W{1'b0}};
      end

      // Slot of the last read. Pad bits of the last column are never read.
      always @(posedge clk) begin
        if (rd_en) begin
          read_slot_reg <= rd_tile_row[SLOT_W-1:0];
        end
      end

      assign read_word = slot_rdata[read_slot_reg][WIDTH-1:0];

    end else begin : g_flop

      // ======================================================================
      // Flop array
      // ======================================================================

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire [WIDTH-1:0] mem_read;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rdata_reg <= mem_read;
        end
      end

      // A depth short of 2^ADDR_W reads through a view of the whole address
      // range whose rows past DEPTH are zero, so no read passes the end of the
      // array.
      if (DEPTH < (1 << ADDR_W)) begin : g_read_pad
        wire [WIDTH-1:0] mem_row[0:(1<<ADDR_W)-1];
        genvar row;
        for (row = 0; row < (1 << ADDR_W); row = row + 1) begin : g_read
          if (row < DEPTH) begin : g_row
            assign mem_row[row] = mem_reg[row];
          end else begin : g_pad
            assign mem_row[row] = {WIDTH{1'b0}};
          end
        end
        assign mem_read = mem_row[rd_addr];
      end else begin : g_read_full
        assign mem_read = mem_reg[rd_addr];
      end

      assign read_word = rdata_reg;

    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================

  // Read data is valid in the cycle after a read only. Simulation drives it
  // unknown in every other cycle, in both mappings, so that no user can come
  // to rely on an older word. Synthesis takes the word as it is, because it
  // would drop the unknown arm anyway and warn wherever the unknown reaches.
`ifdef SYNTHESIS
  assign rd_data = read_word;
`else
  reg read_done_reg;

  always @(posedge clk) begin
    read_done_reg <= rd_en;
  end

  assign rd_data = read_done_reg ? read_word : {WIDTH{1'bx}};
`endif

endmodule
