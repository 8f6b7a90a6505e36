// ============================================================================
// vmd_pipe_delay.v : fixed shift-register delay line
// ============================================================================

// With RESET set the stages clear on reset, for valid bits and other control.
// Data lines leave it clear and carry no reset.
module vmd_pipe_delay (
    clk,
    rst_n,
    in_data,
    out_data
);

  parameter WIDTH = 1;
  parameter STAGES = 1;
  parameter RESET = 0;

  input wire clk;
  // Unused without RESET
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WIDTH-1:0] in_data;
  output wire [WIDTH-1:0] out_data;

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer k;

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk) begin
        if (!rst_n) begin
          for (k = 0; k < STAGES; k = k + 1) begin
            stage_reg[k] <= {WIDTH{1'b0}};
          end
        end else begin
          stage_reg[0] <= in_data;
          for (k = 1; k < STAGES; k = k + 1) begin
            stage_reg[k] <= stage_reg[k-1];
          end
        end
      end
    end else begin : g_plain
      always @(posedge clk) begin
        stage_reg[0] <= in_data;
        for (k = 1; k < STAGES; k = k + 1) begin
          stage_reg[k] <= stage_reg[k-1];
        end
      end
    end
  endgenerate

  assign out_data = stage_reg[STAGES-1];

endmodule
