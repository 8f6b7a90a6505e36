// ============================================================================
// vmd_spread_out.v : grid beat buffer, stream port and closing beat
// ============================================================================

module vmd_spread_out (
    clk,
    rst_n,
    abort,
    advance,
    in_valid,
    in_data,
    in_index,
    in_last,
    m_axis_grid_tvalid,
    m_axis_grid_tready,
    m_axis_grid_tdata,
    m_axis_grid_tuser,
    m_axis_grid_tlast,
    done,
    draining,
    empty,
    evt_stall
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;
  // Lint flags this name because it matches a C library function, which
  // is harmless.
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */

  // Datapath output, taken in every cycle with advance high
  output wire advance;
  input wire in_valid;
  input wire [BEAT_W-1:0] in_data;
  input wire [SPREAD_INDEX_W-1:0] in_index;
  input wire in_last;

  // Grid stream
  output wire m_axis_grid_tvalid;
  input wire m_axis_grid_tready;
  output wire [BEAT_W-1:0] m_axis_grid_tdata;
  output wire [SPREAD_TUSER_W-1:0] m_axis_grid_tuser;
  output wire m_axis_grid_tlast;

  // Status
  output wire done;
  output wire draining;
  output wire empty;
  output wire evt_stall;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Presented beat
  reg                       head_valid_reg;
  reg                       head_valid_next;
  reg  [        BEAT_W-1:0] head_data_reg;
  reg  [SPREAD_INDEX_W-1:0] head_index_reg;
  reg                       head_last_reg;
  reg                       head_close_reg;

  // Beat behind it
  reg                       spare_valid_reg;
  reg                       spare_valid_next;
  reg  [        BEAT_W-1:0] spare_data_reg;
  reg  [SPREAD_INDEX_W-1:0] spare_index_reg;
  reg                       spare_last_reg;

  // Packet and abort state
  reg                       open_reg;
  reg                       pending_reg;
  reg                       advance_reg;
  reg                       done_reg;
  reg                       stall_reg;

  reg                       head_from_spare;
  reg                       head_from_in;
  reg                       head_from_close;
  reg                       spare_from_in;

  wire                      tvalid = rst_n && head_valid_reg;
  wire                      pop = tvalid && m_axis_grid_tready;
  wire                      write = in_valid && advance_reg && !abort;
  wire                      settle = pending_reg && !head_valid_reg;
  wire                      close_now = settle && open_reg;

  // ==========================================================================
  // Buffer moves
  // ==========================================================================

  // An abort keeps only the presented beat. Once that has gone, an open
  // packet gets its closing beat.
  always @(*) begin
    head_valid_next  = head_valid_reg;
    spare_valid_next = spare_valid_reg;
    head_from_spare  = 1'b0;
    head_from_in     = 1'b0;
    head_from_close  = 1'b0;
    spare_from_in    = 1'b0;
    if (abort) begin
      head_valid_next  = head_valid_reg && !pop;
      spare_valid_next = 1'b0;
    end else if (close_now) begin
      head_valid_next = 1'b1;
      head_from_close = 1'b1;
    end else if (pop && spare_valid_reg) begin
      head_from_spare  = 1'b1;
      spare_valid_next = write;
      spare_from_in    = write;
    end else if (pop || !head_valid_reg) begin
      head_valid_next = write;
      head_from_in    = write;
    end else if (write) begin
      spare_valid_next = 1'b1;
      spare_from_in    = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      advance_reg     <= 1'b1;
    end else begin
      head_valid_reg  <= head_valid_next;
      spare_valid_reg <= spare_valid_next;
      advance_reg     <= !spare_valid_next;
    end
  end

  // Beat contents
  always @(posedge clk) begin
    if (head_from_spare) begin
      head_data_reg  <= spare_data_reg;
      head_index_reg <= spare_index_reg;
    end else if (head_from_in) begin
      head_data_reg  <= in_data;
      head_index_reg <= in_index;
    end else if (head_from_close) begin
      head_data_reg  <= {BEAT_W{1'b0}};
      head_index_reg <= {SPREAD_INDEX_W{1'b0}};
    end
    if (spare_from_in) begin
      spare_data_reg  <= in_data;
      spare_index_reg <= in_index;
      spare_last_reg  <= in_last;
    end
  end

  // Framing bits are reset, so tlast and the abort bit are known from reset on
  always @(posedge clk) begin
    if (!rst_n) begin
      head_last_reg  <= 1'b0;
      head_close_reg <= 1'b0;
    end else if (head_from_spare) begin
      head_last_reg  <= spare_last_reg;
      head_close_reg <= 1'b0;
    end else if (head_from_in) begin
      head_last_reg  <= in_last;
      head_close_reg <= 1'b0;
    end else if (head_from_close) begin
      head_last_reg  <= 1'b1;
      head_close_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Packet state
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg    <= 1'b0;
      pending_reg <= 1'b0;
      done_reg    <= 1'b0;
      stall_reg   <= 1'b0;
    end else begin
      if (pop) begin
        open_reg <= !head_last_reg;
      end
      if (abort) begin
        pending_reg <= 1'b1;
      end else if ((settle && !open_reg) || (pop && head_close_reg)) begin
        pending_reg <= 1'b0;
      end
      done_reg  <= pop && head_last_reg && !head_close_reg;
      stall_reg <= tvalid && !m_axis_grid_tready;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign advance            = advance_reg;
  assign m_axis_grid_tvalid = tvalid;
  assign m_axis_grid_tdata  = head_data_reg;
  assign m_axis_grid_tuser  = {head_close_reg, head_index_reg};
  assign m_axis_grid_tlast  = head_last_reg;
  assign done               = done_reg;
  assign draining           = pending_reg;
  assign empty              = !head_valid_reg && !spare_valid_reg && !pending_reg;
  assign evt_stall          = stall_reg;

endmodule
