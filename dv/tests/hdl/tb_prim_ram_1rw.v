// ============================================================================
// tb_prim_ram_1rw.v : single-port RAM test top with several shapes
// ============================================================================

module tb_prim_ram_1rw #(
    parameter NUM_RAMS = 13,
    parameter MAX_W    = 1024,
    parameter MAX_A    = 12
) (
    input                       clk,
    input  [      NUM_RAMS-1:0] en,
    input  [      NUM_RAMS-1:0] we,
    input  [NUM_RAMS*MAX_A-1:0] addr,
    input  [NUM_RAMS*MAX_W-1:0] wdata,
    output [NUM_RAMS*MAX_W-1:0] rdata
);

  // Depth and width of each instance
  function integer ram_depth(input integer index);
    begin
      case (index)
        0:       ram_depth = 512;
        1:       ram_depth = 2080;
        2:       ram_depth = 256;
        3:       ram_depth = 64;
        4:       ram_depth = 128;
        5:       ram_depth = 256;
        6:       ram_depth = 256;
        7:       ram_depth = 256;
        8:       ram_depth = 300;
        9:       ram_depth = 16;
        10:      ram_depth = 64;
        11:      ram_depth = 40;
        default: ram_depth = 2049;
      endcase
    end
  endfunction

  function integer ram_width(input integer index);
    begin
      case (index)
        0:       ram_width = 128;
        1:       ram_width = 64;
        2:       ram_width = 256;
        3:       ram_width = 256;
        4:       ram_width = 64;
        5:       ram_width = 64;
        6:       ram_width = 32;
        7:       ram_width = 34;
        8:       ram_width = 100;
        9:       ram_width = 1024;
        10:      ram_width = 32;
        11:      ram_width = 100;
        default: ram_width = 8;
      endcase
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < NUM_RAMS; k = k + 1) begin : g_ram
      localparam DEPTH = ram_depth(k);
      localparam WIDTH = ram_width(k);
      localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

      wire [WIDTH-1:0] ram_rdata;

      vmd_ram_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (en[k]),
          .we   (we[k]),
          .addr (addr[k*MAX_A+:ADDR_W]),
          .wdata(wdata[k*MAX_W+:WIDTH]),
          .rdata(ram_rdata)
      );

      if (WIDTH < MAX_W) begin : g_pad
        assign rdata[k*MAX_W+:MAX_W] = {{(MAX_W - WIDTH) {1'b0}}, ram_rdata};
      end else begin : g_full
        assign rdata[k*MAX_W+:MAX_W] = ram_rdata;
      end
    end
  endgenerate

endmodule
