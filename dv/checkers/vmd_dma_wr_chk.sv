// ============================================================================
// vmd_dma_wr_chk.sv : write bursts and response count of the DMA
// ============================================================================

module vmd_dma_wr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        drain,
    input logic        combine_en,
    input logic        store_req_valid,
    input logic        store_req_ready,
    input logic [63:0] store_req_addr,
    input logic [23:0] store_req_beats,
    input logic        job_active_reg,
    input logic        job_accept,
    input logic        job_combine,
    input logic        tail_hold,
    input logic        aw_push,
    input logic        aw_push_ready,
    input logic [ 3:0] job_beat_reg,
    input logic [23:0] job_left_reg,
    input logic [ 4:0] burst_len,
    input logic [ 4:0] bursts_reg,
    input logic        aw_fire,
    input logic        aw_out_valid_reg,
    input logic        aw_skid_valid_reg,
    input logic        len_push_ready,
    input logic        len_valid,
    input logic [ 4:0] len_count,
    input logic        w_push,
    input logic [63:0] w_push_strb,
    input logic        sdata_valid,
    input logic        sdata_ready,
    input logic        w_out_valid_reg,
    input logic        w_skid_valid_reg,
    input logic        m_axi_bvalid,
    input logic        b_count,
    input logic        wr_idle,
    input logic        store_done
);

  localparam BURSTS_MAX = 16;
  localparam BEAT_BYTES = 64;

  // Bursts addressed and responses counted since reset, and the end address
  // of the jobs accepted
  int          pushed;
  int          answered;
  logic [63:0] job_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed   <= 0;
      answered <= 0;
    end else begin
      pushed   <= pushed + int'(aw_push);
      answered <= answered + int'(b_count);
      if (job_accept) begin
        job_end <= store_req_addr + 64'(store_req_beats) * BEAT_BYTES;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Every burst fits the job and ends on a 1 KB boundary or at the job end.
  a_burst_fits :
  assert property (aw_push |-> burst_len != 0 && 24'(burst_len) <= job_left_reg);
  a_burst_boundary :
  assert property (aw_push |-> int'(job_beat_reg) + int'(burst_len) == 16 ||
      24'(burst_len) == job_left_reg);

  // Response count and length queue stay in range.
  a_bursts_range :
  assert property (bursts_reg <= BURSTS_MAX);
  a_len_room :
  assert property (aw_fire |-> len_push_ready);
  a_len_within_bursts :
  assert property (len_count <= bursts_reg);
  a_push_below_limit :
  assert property (aw_push |-> bursts_reg < BURSTS_MAX);
  a_bursts_conserved :
  assert property (int'(bursts_reg) == pushed - answered);

  // A job is taken once the one before it is wholly addressed, its own
  // bursts then following the responses still owed. Before that, only a
  // combined job that continues at the end of the open one.
  a_accept_addressed :
  assert property (job_accept && job_active_reg && job_left_reg != 0 |-> combine_en);
  a_accept_no_push :
  assert property (job_accept |-> !aw_push);
  a_combine_contiguous :
  assert property (job_combine |-> store_req_addr == job_end);
  a_store_job_alone :
  assert property (!combine_en && store_req_ready && !drain |-> !job_active_reg ||
      job_left_reg == 0);

  // A store job issues a burst whenever a slot and the address stage are
  // free. A combined job may hold a short tail, but never with fewer than
  // four bursts outstanding, so it cannot wait on itself.
  a_store_issues :
  assert property (!combine_en && job_active_reg && job_left_reg != 0 &&
      bursts_reg < BURSTS_MAX && aw_push_ready && !drain |-> aw_push);
  a_tail_released :
  assert property (job_active_reg && job_left_reg != 0 && bursts_reg < 4 && aw_push_ready &&
      !drain |-> aw_push);

  // An idle write path has no address, length or data left in its stages.
  a_idle_empty :
  assert property (wr_idle |-> !aw_out_valid_reg && !aw_skid_valid_reg && !len_valid &&
      !w_out_valid_reg && !w_skid_valid_reg);

  // A drained burst is finished with its strobes low, and store data is
  // dropped meanwhile.
  a_drain_strobes :
  assert property (drain && w_push |-> w_push_strb == '0);
  a_drain_sink :
  assert property (drain |-> sdata_ready);
  a_done_all_answered :
  assert property (store_done |-> bursts_reg == 0);

  c_bursts_full :
  cover property (bursts_reg == BURSTS_MAX);
  c_drain_pending_data :
  cover property (drain && w_push && !sdata_valid);
  c_response_stall :
  cover property (bursts_reg == BURSTS_MAX && !m_axi_bvalid);
  c_accept_overlap :
  cover property (job_accept && bursts_reg != 0);
  c_accept_at_limit :
  cover property (job_accept && bursts_reg == BURSTS_MAX);
  c_combine :
  cover property (job_combine);
  c_tail_hold :
  cover property (tail_hold && store_req_valid);

endmodule
