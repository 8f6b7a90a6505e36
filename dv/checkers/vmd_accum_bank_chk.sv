// ============================================================================
// vmd_accum_bank_chk.sv : assertions for the accumulator bank
// ============================================================================

module vmd_accum_bank_chk (
    clk,
    rst_n,
    upd_valid,
    upd_row,
    upd_data,
    upd_itot,
    credit_return,
    store_rd_en,
    store_rd_row,
    store_rd_clear,
    store_rd_data,
    sweep_en,
    sweep_row,
    idle,
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data
);

  `include "vmd_defs.vh"

  localparam COMPONENTS = 3;
  localparam FLAGS_LSB = COMPONENTS * FORCE_W;

  // Update accepted in stage A to its RAM write in stage E
  localparam WRITE_LAT = 4;
  localparam STORE_LAT = 2;

  input logic clk;
  input logic rst_n;
  input logic upd_valid;
  input logic [ROW_W-1:0] upd_row;
  input logic [ACC_W-1:0] upd_data;
  input logic upd_itot;
  input logic credit_return;
  input logic store_rd_en;
  input logic [ROW_W-1:0] store_rd_row;
  input logic store_rd_clear;
  input logic [ACC_W-1:0] store_rd_data;
  input logic sweep_en;
  input logic [ROW_W-1:0] sweep_row;
  input logic idle;
  input logic ram_wr_en;
  input logic [ROW_W-1:0] ram_wr_addr;
  input logic [ACC_W-1:0] ram_wr_data;

  // ==========================================================================
  // Reference rows
  // ==========================================================================

  function automatic logic [ACC_W-1:0] row_add(input logic [ACC_W-1:0] row,
                                               input logic [ACC_W-1:0] con);
    logic [FORCE_W-1:0] base;
    logic [FORCE_W-1:0] addend;
    logic [FORCE_W-1:0] sum;
    logic               wrapped;
    begin
      row_add = '0;
      for (int comp = 0; comp < COMPONENTS; comp++) begin
        base = row[comp*FORCE_W+:FORCE_W];
        addend = con[comp*FORCE_W+:FORCE_W];
        sum = base + addend;
        wrapped = ($signed(base) + $signed(addend)) != $signed({sum[FORCE_W-1], sum});
        row_add[comp*FORCE_W+:FORCE_W] = sum;
        row_add[FLAGS_LSB+comp] = row[FLAGS_LSB+comp] | con[FLAGS_LSB+comp] | wrapped;
      end
    end
  endfunction

  typedef struct packed {
    logic             valid;
    logic             itot;
    logic [ROW_W-1:0] row;
    logic [ACC_W-1:0] data;
  } update_t;

  typedef struct packed {
    logic             valid;
    logic             known;
    logic [ACC_W-1:0] data;
  } read_t;

  // Rows become known when swept or cleared, and every row is unknown after
  // reset because updates in flight are lost.
  logic [ACC_W-1:0] shadow[ROWS_PER_BANK];
  logic known[ROWS_PER_BANK];
  update_t flight[WRITE_LAT];
  read_t store_line[STORE_LAT];
  int unsigned accepted;
  int unsigned written;

  wire store_clear_write = store_rd_en && store_rd_clear;
  wire pipe_write = ram_wr_en && !sweep_en && !store_clear_write;

  always_ff @(posedge clk) begin
    update_t done;
    logic [ACC_W-1:0] expect_row;
    if (rst_n !== 1'b1) begin
      for (int row = 0; row < ROWS_PER_BANK; row++) begin
        known[row] <= 1'b0;
      end
      for (int k = 0; k < WRITE_LAT; k++) begin
        flight[k] <= '0;
      end
      for (int k = 0; k < STORE_LAT; k++) begin
        store_line[k] <= '0;
      end
      accepted <= 0;
      written  <= 0;
    end else begin

      // Pipeline write of the update accepted WRITE_LAT cycles ago
      done = flight[WRITE_LAT-1];
      if (done.valid) begin
        a_write_on_time :
        assert (pipe_write && ram_wr_addr == done.row)
        else $error("vmd_accum_bank: update of row %0d not written on time", done.row);
        a_credit_with_itot :
        assert (credit_return == done.itot)
        else
          $error(
              "vmd_accum_bank: credit return %0b for an update with itot %0b",
              credit_return,
              done.itot
          );
        if (known[done.row]) begin
          expect_row = row_add(shadow[done.row], done.data);
          a_write_value :
          assert (ram_wr_data == expect_row)
          else
            $error(
                "vmd_accum_bank: row %0d written %h, expected %h (a contribution lost or doubled)",
                done.row,
                ram_wr_data,
                expect_row
            );
          shadow[done.row] <= expect_row;
        end
      end else begin
        a_no_stray_write :
        assert (!pipe_write)
        else $error("vmd_accum_bank: RAM write with no update due");
        a_no_stray_credit :
        assert (!credit_return)
        else $error("vmd_accum_bank: credit return with no i total written");
      end

      // Sweep and clear writes
      if (sweep_en) begin
        a_sweep_write :
        assert (ram_wr_en && ram_wr_addr == sweep_row && ram_wr_data == '0)
        else $error("vmd_accum_bank: sweep of row %0d not written as zero", sweep_row);
        shadow[sweep_row] <= '0;
        known[sweep_row]  <= 1'b1;
      end
      if (store_clear_write) begin
        a_clear_write :
        assert (ram_wr_en && ram_wr_addr == store_rd_row && ram_wr_data == '0)
        else $error("vmd_accum_bank: clear of row %0d not written as zero", store_rd_row);
      end

      // Store reads return the row as it was before any clear
      if (store_line[STORE_LAT-1].valid && store_line[STORE_LAT-1].known) begin
        a_store_data :
        assert (store_rd_data == store_line[STORE_LAT-1].data)
        else
          $error(
              "vmd_accum_bank: store read %h, expected %h",
              store_rd_data,
              store_line[STORE_LAT-1].data
          );
      end
      store_line[0] <= '{
          valid: store_rd_en,
          known: known[store_rd_row],
          data: shadow[store_rd_row]
      };
      for (int k = 1; k < STORE_LAT; k++) begin
        store_line[k] <= store_line[k-1];
      end
      if (store_clear_write) begin
        shadow[store_rd_row] <= '0;
        known[store_rd_row]  <= 1'b1;
      end

      flight[0] <= '{valid: upd_valid, itot: upd_itot, row: upd_row, data: upd_data};
      for (int k = 1; k < WRITE_LAT; k++) begin
        flight[k] <= flight[k-1];
      end
      accepted <= accepted + int'(upd_valid);
      written  <= written + int'(pipe_write);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_control_known :
  assert property (!$isunknown({upd_valid, store_rd_en, sweep_en, credit_return, idle}));
  a_update_known :
  assert property (upd_valid |-> !$isunknown({upd_row, upd_data, upd_itot}));

  // Store and sweep run only while no update is in the bank
  a_store_alone :
  assert property (store_rd_en |-> !upd_valid && !sweep_en && idle);
  a_sweep_alone :
  assert property (sweep_en |-> !upd_valid && idle);

  // Every update is written once, and idle means none is in flight
  a_in_flight_bound :
  assert property (accepted - written <= WRITE_LAT);
  a_idle_empty :
  assert property (idle |-> accepted == written);

  // Forwarding at every distance
  for (genvar distance = 1; distance <= WRITE_LAT; distance++) begin : g_hazard
    c_same_row :
    cover property (upd_valid && $past(upd_valid, distance) && upd_row == $past(upd_row, distance));
  end
  // Overflow flags through combining: a flagged update and a clean one to
  // the same row, in both orders, at every forwarding distance and one past it
  for (genvar distance = 1; distance <= WRITE_LAT + 1; distance++) begin : g_flag_order
    c_flag_then_clean :
    cover property (upd_valid && upd_data[FLAGS_LSB+:COMPONENTS] == '0 && $past(
        upd_valid && upd_data[FLAGS_LSB+:COMPONENTS] != '0, distance
    ) && upd_row == $past(
        upd_row, distance
    ));
    c_clean_then_flag :
    cover property (upd_valid && upd_data[FLAGS_LSB+:COMPONENTS] != '0 && $past(
        upd_valid && upd_data[FLAGS_LSB+:COMPONENTS] == '0, distance
    ) && upd_row == $past(
        upd_row, distance
    ));
  end
  c_row_every_cycle :
  cover property ((upd_valid && $past(upd_valid) && upd_row == $past(upd_row)) [* 8]);
  c_wrap :
  cover property (pipe_write && ram_wr_data[FLAGS_LSB+:COMPONENTS] != '0);

endmodule
