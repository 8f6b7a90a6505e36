// ============================================================================
// vmd_ram_1rw.v : single-port RAM wrapper with macro tiling
// ============================================================================

module vmd_ram_1rw (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 512;
  parameter WIDTH = 128;
  parameter ADDR_W = 9;

  `include "vmd_ram_macros.vh"

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // Word of the last read, from the mapping below
  wire [WIDTH-1:0] read_word;

  generate
    if (USE_MACROS) begin : g_macro

      // ======================================================================
      // Macro tiles
      // ======================================================================

      localparam SEL = best_macro(MACRO_256X128, MACRO_256X34);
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

      wire [ADDR_W+TILE_AW-1:0] addr_wide = {{TILE_AW{1'b0}}, addr};
      wire [       TILE_AW-1:0] tile_addr = addr_wide[TILE_AW-1:0];
      wire [        ADDR_W-1:0] tile_row = addr_wide[ADDR_W+TILE_AW-1:TILE_AW];
      wire [         BUS_W-1:0] wdata_bus;
      wire [         BUS_W-1:0] slot_rdata                                     [0:SLOT_ROWS-1];
      wire                      read = en && !we;

      reg  [        SLOT_W-1:0] read_slot_reg;

      assign wdata_bus[WIDTH-1:0] = wdata;
      if (BUS_W > WIDTH) begin : g_wdata_pad
        assign wdata_bus[BUS_W-1:WIDTH] = {(BUS_W - WIDTH) {1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ce = en && (tile_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = wdata_bus[col*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign slot_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          case (SEL)
            MACRO_256X128: begin : g_m
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_256X256: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_256X64: begin : g_m
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_64X256: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_128X64: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_2048X39: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            MACRO_256X32: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            default:
            begin : g_m
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
          endcase
        end
      end

      // Spill rows in flops
      if (SPILL_ROWS > 0) begin : g_spill
        reg  [WIDTH-1:0] spill_reg                                  [     0:SPILL_ROWS-1];
        wire [WIDTH-1:0] spill_row_data                             [0:SPILL_READ_ROWS-1];
        reg  [WIDTH-1:0] spill_rdata_reg;
        wire             spill_hit = (tile_row == ROWS[ADDR_W-1:0]);

        always @(posedge clk) begin
          if (en && we && spill_hit) begin
            spill_reg[tile_addr[SPILL_AW-1:0]] <= wdata;
          end
          if (read && spill_hit) begin
            spill_rdata_reg <= spill_row_data[tile_addr[SPILL_AW-1:0]];
          end
        end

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

      // Slot select past the last slot reads zero
      genvar slot;
      for (slot = SLOTS; slot < SLOT_ROWS; slot = slot + 1) begin : g_slot_pad
        assign slot_rdata[slot] = {BUS_W{1'b0}};
      end

      // Slot of the last read. Pad bits of the last column are never read.
      always @(posedge clk) begin
        if (read) begin
          read_slot_reg <= tile_row[SLOT_W-1:0];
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
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (en && !we) begin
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
        assign mem_read = mem_row[addr];
      end else begin : g_read_full
        assign mem_read = mem_reg[addr];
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
  assign rdata = read_word;
`else
  reg read_done_reg;

  always @(posedge clk) begin
    read_done_reg <= en && !we;
  end

  assign rdata = read_done_reg ? read_word : {WIDTH{1'bx}};
`endif

endmodule
