// ============================================================================
// vmd_spread_fv.sv : proof harness for the spread unit
// ============================================================================

// Every input is free but for the job fields the engine checks, so jobs,
// aborts, bank grants, records and tready come in any cycle.

`ifndef FV_BANKS
`define FV_BANKS 8
`endif

module vmd_spread_fv (
    clk,
    rst_n,
    job_valid,
    job_first,
    job_count,
    job_grid,
    abort,
    gather_valid,
    bank_rec,
    m_axis_grid_tready
);

  parameter NUM_BANKS = `FV_BANKS;

  `include "vmd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic job_valid;
  input logic [ATOM_W-1:0] job_first;
  input logic [ATOM_CNT_W-1:0] job_count;
  input logic [SPREAD_GRID_W-1:0] job_grid;
  input logic abort;
  input logic [NUM_BANKS-1:0] gather_valid;
  input logic [NUM_BANKS*REC_W-1:0] bank_rec;
  input logic m_axis_grid_tready;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                       job_ready;
  logic                       done;
  logic                       idle;
  logic [      NUM_BANKS-1:0] rd_valid;
  logic [NUM_BANKS*ROW_W-1:0] rd_row;
  logic                       m_axis_grid_tvalid;
  logic [         BEAT_W-1:0] m_axis_grid_tdata;
  logic [ SPREAD_TUSER_W-1:0] m_axis_grid_tuser;
  logic                       m_axis_grid_tlast;
  logic                       evt_stall;

  vmd_spread #(
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_first         (job_first),
      .job_count         (job_count),
      .job_grid          (job_grid),
      .abort             (abort),
      .done              (done),
      .idle              (idle),
      .gather_valid      (gather_valid),
      .rd_valid          (rd_valid),
      .rd_row            (rd_row),
      .bank_rec          (bank_rec),
      .m_axis_grid_tvalid(m_axis_grid_tvalid),
      .m_axis_grid_tready(m_axis_grid_tready),
      .m_axis_grid_tdata (m_axis_grid_tdata),
      .m_axis_grid_tuser (m_axis_grid_tuser),
      .m_axis_grid_tlast (m_axis_grid_tlast),
      .evt_stall         (evt_stall)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // Jobs as the engine takes them: at least one atom, all loaded, and grid
  // sizes in range
  always_comb begin
    if (init_reg) assume (!rst_n);
    if (job_valid) begin
      assume (job_count != '0);
      assume (int'(job_first) + int'(job_count) <= NUM_BANKS * ROWS_PER_BANK);
      assume (int'(job_grid[SPREAD_KX_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
      assume (int'(job_grid[SPREAD_KY_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
      assume (int'(job_grid[SPREAD_KZ_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
    end
  end

`ifdef FV_BANK
  // ==========================================================================
  // Bank slots
  // ==========================================================================

  a_bank_free :
  assert property (@(posedge clk) (rd_valid & gather_valid) == '0);
`endif

`ifdef FV_HOLD
  // ==========================================================================
  // Stream rules
  // ==========================================================================

  logic                      stall_reg;
  logic [        BEAT_W-1:0] tdata_reg;
  logic [SPREAD_TUSER_W-1:0] tuser_reg;
  logic                      tlast_reg;

  always_ff @(posedge clk) begin
    stall_reg <= rst_n && m_axis_grid_tvalid && !m_axis_grid_tready;
    tdata_reg <= m_axis_grid_tdata;
    tuser_reg <= m_axis_grid_tuser;
    tlast_reg <= m_axis_grid_tlast;
  end

  a_reset_quiet :
  assert property (@(posedge clk) rst_n || !m_axis_grid_tvalid);
  a_valid_hold :
  assert property (@(posedge clk) !rst_n || !stall_reg || m_axis_grid_tvalid);
  a_beat_stable :
  assert property (@(posedge clk) !rst_n || !stall_reg ||
                   (m_axis_grid_tdata == tdata_reg && m_axis_grid_tuser == tuser_reg &&
                    m_axis_grid_tlast == tlast_reg));
`endif

endmodule
