// ============================================================================
// vmd_reduce_chk.sv : assertions for the reduction and group read-out
// ============================================================================

module vmd_reduce_chk (
    clk,
    rst_n,
    part_energy,
    part_virial,
    part_clear,
    reduce_collect,
    reduce_clear,
    reduce_busy,
    trailer,
    energy_total,
    part_group,
    group_sel,
    group_rd_clear,
    group_clear,
    groups_start,
    groups_clear,
    groups_abort,
    groups_busy,
    gdata_valid,
    gdata_ready,
    gdata_data
);

  parameter NUM_PIPES = 4;

  `include "vmd_defs.vh"

  localparam SUMS = 1 + VIRIAL_N;

  // Walk of every pipeline, the last add and the carry flush
  localparam BUSY_CYCLES = NUM_PIPES + 2;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PIPES*ENERGY_W-1:0] part_energy;
  input logic [NUM_PIPES*VIRIAL_N*ENERGY_W-1:0] part_virial;
  input logic part_clear;
  input logic reduce_collect;
  input logic reduce_clear;
  input logic reduce_busy;
  input logic [TRAILER_W-1:0] trailer;
  input logic [ENERGY_W-1:0] energy_total;
  input logic [NUM_PIPES*ENERGY_W-1:0] part_group;
  input logic [GROUP_SUM_W-1:0] group_sel;
  input logic [NUM_PIPES-1:0] group_rd_clear;
  input logic group_clear;
  input logic groups_start;
  input logic groups_clear;
  input logic groups_abort;
  input logic groups_busy;
  input logic gdata_valid;
  input logic gdata_ready;
  input logic [BEAT_W-1:0] gdata_data;

  // ==========================================================================
  // Read-out bookkeeping
  // ==========================================================================

  // Beats taken, the clear mode and the pipeline sums cleared in the
  // read-out under way
  logic [1:0] beats_taken;
  logic clear_mode;
  logic [GROUP_SUMS*NUM_PIPES-1:0] sums_cleared;

  wire beat_take = gdata_valid && gdata_ready;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1 || groups_abort) begin
      beats_taken  <= '0;
      clear_mode   <= 1'b0;
      sums_cleared <= '0;
    end else begin
      if (groups_start) begin
        beats_taken  <= '0;
        clear_mode   <= groups_clear;
        sums_cleared <= '0;
      end else if (beat_take) begin
        beats_taken <= beats_taken + 2'd1;
      end
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (group_rd_clear[pipe]) begin
          a_clear_once :
          assert (!sums_cleared[group_sel*NUM_PIPES+pipe])
          else $error("vmd_reduce: sum %0d of pipeline %0d cleared twice", group_sel, pipe);
          sums_cleared[group_sel*NUM_PIPES+pipe] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Reference totals
  // ==========================================================================

  logic [ENERGY_W-1:0] expect_total                                                     [SUMS];
  logic [ENERGY_W-1:0] collect_sum                                                      [SUMS];
  logic                collecting;

  wire                 collect_accept = reduce_collect && !reduce_busy && !reduce_clear;

  always_ff @(posedge clk) begin
    logic [ENERGY_W-1:0] sum;
    if (rst_n !== 1'b1 || reduce_clear) begin
      for (int k = 0; k < SUMS; k++) begin
        expect_total[k] <= '0;
      end
      collecting <= 1'b0;
    end else if (collect_accept) begin
      for (int k = 0; k < SUMS; k++) begin
        sum = '0;
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          if (k == 0) begin
            sum = sum + part_energy[pipe*ENERGY_W+:ENERGY_W];
          end else begin
            sum = sum + part_virial[(pipe*VIRIAL_N+k-1)*ENERGY_W+:ENERGY_W];
          end
        end
        collect_sum[k] <= sum;
      end
      collecting <= 1'b1;
    end else if (collecting && !reduce_busy) begin
      for (int k = 0; k < SUMS; k++) begin
        sum = expect_total[k] + collect_sum[k];
        a_totals :
        assert (trailer[k*ENERGY_W+:ENERGY_W] == sum)
        else
          $error("vmd_reduce: total %0d is %h, expected %h", k, trailer[k*ENERGY_W+:ENERGY_W], sum);
        expect_total[k] <= sum;
      end
      collecting <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  default clocking cb @(posedge clk);
  endclocking

  a_reset_clear :
  assert property (!rst_n |=> !reduce_busy && trailer == '0);
  a_groups_reset :
  assert property (!rst_n |=> !groups_busy && !gdata_valid && group_rd_clear == '0);

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
      {
        reduce_busy,
        part_clear,
        trailer,
        group_sel,
        group_rd_clear,
        group_clear,
        groups_busy,
        gdata_valid
      }
  ));

  // Engine contract: one request at a time
  a_collect_idle :
  assert property (reduce_collect |-> !reduce_busy && !reduce_clear);

  // Partials hold still while they are read
  a_partials_stable :
  assert property (reduce_busy && !part_clear |=> $stable(part_energy) && $stable(part_virial));

  // A clear ends a collection early
  a_busy_length :
  assert property (disable iff (!rst_n || reduce_clear)
                   collect_accept |=> reduce_busy [* BUSY_CYCLES] ##1 !reduce_busy);
  a_part_clear_once :
  assert property (disable iff (!rst_n || reduce_clear)
                   collect_accept |-> ##BUSY_CYCLES part_clear ##1 !part_clear);
  a_part_clear_cause :
  assert property (part_clear |-> $past(reduce_clear) || (reduce_busy && !$past(part_clear)));
  a_clear_pulses :
  assert property (reduce_clear |=> part_clear && !reduce_busy && trailer == '0);

  // Totals and layout
  a_trailer_pad :
  assert property (trailer[TRAILER_W-1:SUMS*ENERGY_W] == '0);
  a_energy :
  assert property (energy_total == trailer[0+:ENERGY_W]);
  a_hold :
  assert property (!reduce_busy && !reduce_clear && !collect_accept |=> $stable(trailer));

  // Group read-out: started from idle, busy until its third beat is taken,
  // every beat held until taken, every sum of every pipeline cleared once
  // with clear, and the pipelines cleared only after an abort
  a_groups_start_idle :
  assert property (groups_start |-> !groups_busy);
  a_groups_busy_rise :
  assert property (groups_start && !groups_abort |=> groups_busy);
  a_groups_busy_end :
  assert property ($fell(
      groups_busy
  ) |-> $past(
      groups_abort
  ) || ($past(
      beat_take
  ) && beats_taken == 2'd3));
  a_three_beats :
  assert property (beat_take |-> beats_taken < 2'd3);
  a_beat_held :
  assert property (gdata_valid && !gdata_ready && !groups_abort |=> gdata_valid && $stable(
      gdata_data
  ));
  a_beat_in_readout :
  assert property (gdata_valid |-> groups_busy);
  a_last_beat_pad :
  assert property (gdata_valid && beats_taken == 2'd2 |->
      gdata_data[BEAT_W-1:(GROUP_SUMS-2*SUMS_PER_BEAT)*ENERGY_W] == '0);
  a_sel_range :
  assert property (group_sel < GROUP_SUMS);
  a_rd_clear_one :
  assert property ($onehot0(group_rd_clear));
  a_rd_clear_mode :
  assert property (group_rd_clear != '0 |-> groups_busy && clear_mode);
  a_all_cleared :
  assert property ($fell(groups_busy) && !$past(groups_abort) && clear_mode |-> &sums_cleared);
  a_group_clear_cause :
  assert property (group_clear |-> $past(groups_abort) && !groups_busy);
  a_abort_ends :
  assert property (groups_abort |=> !groups_busy && !gdata_valid && group_rd_clear == '0);

  c_collect :
  cover property (collect_accept);
  c_clear :
  cover property (reduce_clear);
  c_groups :
  cover property (groups_start && !groups_clear);
  c_groups_clear :
  cover property (groups_start && groups_clear);
  c_groups_held :
  cover property (gdata_valid && !gdata_ready);
  c_groups_abort :
  cover property (groups_abort && groups_busy);

endmodule
