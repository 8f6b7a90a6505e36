// ============================================================================
// tb_prim_ram_1r1w.v : one-read one-write RAM test top with several shapes
// ============================================================================

module tb_prim_ram_1r1w #(
    parameter NUM_RAMS = 8,
    parameter MAX_W    = 512,
    parameter MAX_A    = 9
) (
    input                       clk,
    input  [      NUM_RAMS-1:0] rd_en,
    input  [NUM_RAMS*MAX_A-1:0] rd_addr,
    output [NUM_RAMS*MAX_W-1:0] rd_data,
    input  [      NUM_RAMS-1:0] wr_en,
    input  [NUM_RAMS*MAX_A-1:0] wr_addr,
    input  [NUM_RAMS*MAX_W-1:0] wr_data
);

  // Depth and width of each instance
  function integer ram_depth(input integer index);
    begin
      case (index)
        0:       ram_depth = 512;
        1:       ram_depth = 256;
        2:       ram_depth = 64;
        3:       ram_depth = 32;
        4:       ram_depth = 130;
        5:       ram_depth = 40;
        6:       ram_depth = 16;
        default: ram_depth = 100;
      endcase
    end
  endfunction

  function integer ram_width(input integer index);
    begin
      case (index)
        0:       ram_width = 147;
        1:       ram_width = 512;
        2:       ram_width = 128;
        3:       ram_width = 138;
        4:       ram_width = 64;
        5:       ram_width = 64;
        6:       ram_width = 200;
        default: ram_width = 147;
      endcase
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < NUM_RAMS; k = k + 1) begin : g_ram
      localparam DEPTH = ram_depth(k);
      localparam WIDTH = ram_width(k);
      localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      wire [WIDTH-1:0] ram_rd_data;

      vmd_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en[k]),
          .rd_addr(rd_addr[k*MAX_A+:ADDR_W]),
          .rd_data(ram_rd_data),
          .wr_en  (wr_en[k]),
          .wr_addr(wr_addr[k*MAX_A+:ADDR_W]),
          .wr_data(wr_data[k*MAX_W+:WIDTH])
      );

      if (WIDTH < MAX_W) begin : g_pad
        assign rd_data[k*MAX_W+:MAX_W] = {{(MAX_W - WIDTH) {1'b0}}, ram_rd_data};
      end else begin : g_full
        assign rd_data[k*MAX_W+:MAX_W] = ram_rd_data;
      end
    end
  endgenerate

endmodule
