// ============================================================================
// vmd_accum_bank_fv.sv : proof harness for one accumulator bank
// ============================================================================

module vmd_accum_bank_fv (
    clk,
    rst_n,
    watch_row,
    upd_valid,
    upd_row,
    upd_data,
    upd_itot,
    store_rd_en,
    store_rd_row,
    store_rd_clear,
    sweep_en,
    sweep_row
);

  `include "vmd_defs.vh"

  localparam COMPONENTS = 3;
  localparam SUMS_W = COMPONENTS * FORCE_W;
  localparam DEPTH = 4;

  input logic clk;
  input logic rst_n;
  input logic [ROW_W-1:0] watch_row;
  input logic upd_valid;
  input logic [ROW_W-1:0] upd_row;
  input logic [ACC_W-1:0] upd_data;
  input logic upd_itot;
  input logic store_rd_en;
  input logic [ROW_W-1:0] store_rd_row;
  input logic store_rd_clear;
  input logic sweep_en;
  input logic [ROW_W-1:0] sweep_row;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic             credit_return;
  logic [ACC_W-1:0] store_rd_data;
  logic             idle;

  vmd_accum_bank u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .upd_valid     (upd_valid),
      .upd_row       (upd_row),
      .upd_data      (upd_data),
      .upd_itot      (upd_itot),
      .credit_return (credit_return),
      .store_rd_en   (store_rd_en),
      .store_rd_row  (store_rd_row),
      .store_rd_clear(store_rd_clear),
      .store_rd_data (store_rd_data),
      .sweep_en      (sweep_en),
      .sweep_row     (sweep_row),
      .idle          (idle)
  );

  // Stored word of the watched row
  logic [ACC_W-1:0] stored;

  assign stored = u_dut.u_ram.g_flop.mem_reg[watch_row];

  // Reference sum: 48-bit wrap per component, and a sticky flag set by either
  // operand's flag or a signed overflow
  function automatic logic [ACC_W-1:0] acc_add(input logic [ACC_W-1:0] base,
                                               input logic [ACC_W-1:0] con);
    logic [FORCE_W-1:0] sum;
    acc_add = '0;
    for (int c = 0; c < COMPONENTS; c++) begin
      sum = base[c*FORCE_W+:FORCE_W] + con[c*FORCE_W+:FORCE_W];
      acc_add[c*FORCE_W+:FORCE_W] = sum;
      acc_add[SUMS_W+c] = base[SUMS_W+c] || con[SUMS_W+c] ||
          (base[c*FORCE_W+FORCE_W-1] == con[c*FORCE_W+FORCE_W-1] &&
           sum[FORCE_W-1] != base[c*FORCE_W+FORCE_W-1]);
    end
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic [      1:0] low_count_reg;
  logic [ROW_W-1:0] watch_row_reg;
  logic             init_reg = 1'b1;

  always_ff @(posedge clk) begin
    init_reg      <= 1'b0;
    watch_row_reg <= watch_row;
    if (rst_n) begin
      low_count_reg <= '0;
    end else if (low_count_reg != 2'd2) begin
      low_count_reg <= low_count_reg + 1'b1;
    end
  end

  // Reset lasts two cycles or more, and brings no traffic. Store reads and the
  // sweep run only while the pipeline is empty, one at a time.
  always_comb begin
    if (init_reg) assume (!rst_n && low_count_reg == 2'd0);
    if (!init_reg) assume (watch_row == watch_row_reg);
    if (rst_n && low_count_reg != 2'd0) assume (low_count_reg == 2'd2);
    if (!rst_n) assume (!upd_valid && !store_rd_en && !sweep_en);
    if (store_rd_en || sweep_en) assume (idle && !upd_valid);
    assume (!(store_rd_en && sweep_en));
  end

  // ==========================================================================
  // Shadow model
  // ==========================================================================
  // The shadow starts from the word stored when reset ends. A sweep or clear
  // of the watched row zeroes it, and every accepted update to that row adds
  // to it. A second copy adds each update only when the pipeline writes it.
  logic             watch_hit;
  logic             watch_clear;
  logic [ACC_W-1:0] shadow_reg;
  logic [ACC_W-1:0] written_reg;
  logic [DEPTH-1:0] flight_valid_reg;
  logic [ACC_W-1:0] flight_data_reg  [DEPTH];
  logic [ACC_W-1:0] pending;
  logic [ACC_W-1:0] shadow_next;

  // Watched updates of the last five cycles and whether each carried a flag
  logic [  DEPTH:0] hist_hit_reg;
  logic [  DEPTH:0] hist_flag_reg;
  logic             upd_flagged;

  assign upd_flagged = upd_data[ACC_W-1:SUMS_W] != '0;

  assign shadow_next = acc_add(shadow_reg, upd_data);
  assign watch_hit = upd_valid && upd_row == watch_row;
  assign watch_clear = (sweep_en && sweep_row == watch_row) ||
      (store_rd_en && store_rd_clear && store_rd_row == watch_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg       <= stored;
      written_reg      <= stored;
      flight_valid_reg <= '0;
    end else begin
      if (watch_clear) begin
        shadow_reg <= '0;
      end else if (watch_hit) begin
        shadow_reg <= shadow_next;
      end

      if (watch_clear) begin
        written_reg <= '0;
      end else if (flight_valid_reg[DEPTH-1]) begin
        written_reg <= acc_add(written_reg, flight_data_reg[DEPTH-1]);
      end

      flight_valid_reg <= {flight_valid_reg[DEPTH-2:0], watch_hit};
    end
    hist_hit_reg <= {hist_hit_reg[DEPTH-1:0], rst_n && watch_hit};
    hist_flag_reg <= {hist_flag_reg[DEPTH-1:0], upd_flagged};
    flight_data_reg[0] <= upd_data;
    for (int k = 1; k < DEPTH; k++) flight_data_reg[k] <= flight_data_reg[k-1];
  end

  // Written word with the updates still in flight applied, oldest first
  always_comb begin
    pending = written_reg;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (flight_valid_reg[k]) pending = acc_add(pending, flight_data_reg[k]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Once drained, the stored sums and flags are the shadow's
  a_drained_sums :
  assert property (@(posedge clk) !rst_n || !idle || stored[SUMS_W-1:0] == shadow_reg[SUMS_W-1:0]);
  a_drained_flags :
  assert property (@(posedge clk) !rst_n || !idle || stored[ACC_W-1:SUMS_W] == shadow_reg[ACC_W-1:SUMS_W]);

  // Each write adds exactly its own update to the stored word
  a_written :
  assert property (@(posedge clk) !rst_n || stored == written_reg);
  a_in_flight :
  assert property (@(posedge clk) !rst_n || pending == shadow_reg);

  // Forwarding distances of one to four updates, and the store read
  c_forward_1 :
  cover property (@(posedge clk) rst_n && watch_hit && flight_valid_reg[0]);
  c_forward_2 :
  cover property (@(posedge clk) rst_n && watch_hit && flight_valid_reg[1] && !flight_valid_reg[0]);
  c_forward_3 :
  cover property (@(posedge clk) rst_n && watch_hit && flight_valid_reg[2] && flight_valid_reg[1:0] == '0);
  c_forward_4 :
  cover property (@(posedge clk) rst_n && watch_hit && flight_valid_reg[3] && flight_valid_reg[2:0] == '0);
  c_forward_all :
  cover property (@(posedge clk) rst_n && watch_hit && flight_valid_reg == '1);
  // A flagged update followed by a clean one to the same row, and the
  // reverse, at every forwarding distance and one past it
  for (genvar distance = 1; distance <= DEPTH + 1; distance++) begin : g_flag_order
    logic between;

    if (distance == 1) begin : g_next
      assign between = 1'b0;
    end else begin : g_later
      assign between = hist_hit_reg[distance-2:0] != '0;
    end

    c_flag_then_clean :
    cover property (@(posedge clk) rst_n && watch_hit && !upd_flagged && hist_hit_reg[distance-1] &&
                    hist_flag_reg[distance-1] && !between);
    c_clean_then_flag :
    cover property (@(posedge clk) rst_n && watch_hit && upd_flagged && hist_hit_reg[distance-1] &&
                    !hist_flag_reg[distance-1] && !between);
  end

  c_overflow :
  cover property (@(posedge clk) rst_n && watch_hit && !shadow_reg[SUMS_W] && !upd_data[SUMS_W] &&
                  shadow_next[SUMS_W]);

endmodule
