// ============================================================================
// vmd_dma_chk.sv : AXI master and client rules of the DMA
// ============================================================================

module vmd_dma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic [  3:0] m_axi_arqos,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awlock,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic [  3:0] m_axi_awqos,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         dfetch_req_valid,
    input logic         dfetch_req_ready,
    input logic [ 63:0] dfetch_req_addr,
    input logic [ 23:0] dfetch_req_beats,
    input logic         desc_valid,
    input logic         desc_ready,
    input logic [511:0] desc_data,
    input logic         list_req_valid,
    input logic         list_req_ready,
    input logic [ 63:0] list_req_addr,
    input logic [ 23:0] list_req_beats,
    input logic [  3:0] list_req_tag,
    input logic         list_valid,
    input logic         list_ready,
    input logic [511:0] list_data,
    input logic         aload_req_valid,
    input logic         aload_req_ready,
    input logic         aload_done,
    input logic         atom_wr_valid,
    input logic [ 13:0] atom_wr_index,
    input logic [  3:0] atom_wr_mask,
    input logic         tload_req_valid,
    input logic         tload_req_ready,
    input logic         tload_done,
    input logic         table_wr_valid,
    input logic         yload_req_valid,
    input logic         yload_req_ready,
    input logic         yload_done,
    input logic         type_wr_valid,
    input logic         store_req_valid,
    input logic         store_req_ready,
    input logic         store_done,
    input logic         sdata_valid,
    input logic         sdata_ready,
    input logic [511:0] sdata_data,
    input logic [ 63:0] sdata_strb,
    input logic         hidx_req_valid,
    input logic         hidx_req_ready,
    input logic [ 63:0] hidx_req_addr,
    input logic [ 23:0] hidx_req_beats,
    input logic         hidx_valid,
    input logic         hidx_ready,
    input logic [511:0] hidx_data,
    input logic         hidx_err,
    input logic         hrec_req_valid,
    input logic         hrec_req_ready,
    input logic [ 63:0] hrec_req_addr,
    input logic [ 23:0] hrec_req_beats,
    input logic         hrec_valid,
    input logic         hrec_ready,
    input logic [511:0] hrec_data,
    input logic         hrec_err,
    input logic         brd_req_valid,
    input logic         brd_req_ready,
    input logic [ 63:0] brd_req_addr,
    input logic [ 23:0] brd_req_beats,
    input logic         brd_valid,
    input logic         brd_ready,
    input logic [511:0] brd_data,
    input logic         brd_err,
    input logic         bwr_req_valid,
    input logic         bwr_req_ready,
    input logic [ 63:0] bwr_req_addr,
    input logic [ 23:0] bwr_req_beats,
    input logic         bwr_data_valid,
    input logic         bwr_data_ready,
    input logic [511:0] bwr_data,
    input logic [ 63:0] bwr_strb,
    input logic         drain,
    input logic         dma_idle,
    input logic         dma_wr_idle,
    input logic         dma_err_valid,
    input logic         dma_err_write,
    input logic [  2:0] dma_err_client,
    input logic [  3:0] dma_err_tag
);

  `include "vmd_defs.vh"

  localparam CLIENT_LIST = 3'd1;
  localparam CLIENT_TYPE = 3'd4;
  localparam CLIENT_STORE = 3'd5;
  localparam WRITES_MAX = 16;
  localparam BURST_Q = 32;
  localparam IMPORTS = 3;
  localparam IMPORT_INDEX = 0;
  localparam IMPORT_RECORDS = 1;
  localparam IMPORT_BUILD = 2;
  localparam IMPORT_Q = 32;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  logic        ar_fire;
  logic        r_fire;
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;

  // Reads outstanding per ID and beats still due
  logic [15:0] read_open;
  logic [ 4:0] read_left    [     16];

  // Write bursts addressed and not answered, lengths of bursts awaiting data
  int          writes_open;
  logic [ 3:0] burst_len_q  [BURST_Q];
  int          burst_wr;
  int          burst_rd;
  logic [ 3:0] burst_beat;

  // Jobs accepted and not finished
  logic        aload_open;
  logic        tload_open;
  logic        yload_open;
  logic        store_open;
  logic        build_open;
  logic        build_accept;

  // Import and builder read jobs accepted and not yet delivered in full:
  // start beat within its 1 KB block and length, the beats of the head job
  // delivered, and whether the last beat had an error with more of its burst
  // to come
  logic        imp_req_fire [IMPORTS];
  logic [ 3:0] imp_req_start[IMPORTS];
  logic [23:0] imp_req_beats[IMPORTS];
  logic        imp_beat_fire[IMPORTS];
  logic        imp_beat_err [IMPORTS];
  logic [ 3:0] imp_start_q  [IMPORTS] [IMPORT_Q];
  logic [23:0] imp_beats_q  [IMPORTS] [IMPORT_Q];
  int          imp_wr       [IMPORTS];
  int          imp_rd       [IMPORTS];
  logic [23:0] imp_pos      [IMPORTS];
  logic        imp_err_run  [IMPORTS];
  logic        imp_job_open [IMPORTS];
  logic        imp_burst_end[IMPORTS];

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open   <= '0;
      writes_open <= 0;
      burst_wr    <= 0;
      burst_rd    <= 0;
      burst_beat  <= '0;
    end else begin
      for (int id = 0; id < 16; id++) begin
        if (ar_fire && int'(m_axi_arid) == id) begin
          read_open[id] <= 1'b1;
          read_left[id] <= {1'b0, m_axi_arlen[3:0]} + 5'd1;
        end else if (r_fire && int'(m_axi_rid) == id) begin
          read_left[id] <= read_left[id] - 5'd1;
          if (read_left[id] == 5'd1) begin
            read_open[id] <= 1'b0;
          end
        end
      end
      writes_open <= writes_open + int'(aw_fire) - int'(b_fire);
      if (aw_fire) begin
        burst_len_q[burst_wr%BURST_Q] <= m_axi_awlen[3:0];
        burst_wr <= burst_wr + 1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          burst_beat <= '0;
          burst_rd   <= burst_rd + 1;
        end else begin
          burst_beat <= burst_beat + 1'b1;
        end
      end
    end
  end

  assign imp_req_fire[IMPORT_INDEX]    = hidx_req_valid && hidx_req_ready && !drain;
  assign imp_req_start[IMPORT_INDEX]   = hidx_req_addr[9:6];
  assign imp_req_beats[IMPORT_INDEX]   = hidx_req_beats;
  assign imp_beat_fire[IMPORT_INDEX]   = hidx_valid && hidx_ready;
  assign imp_beat_err[IMPORT_INDEX]    = hidx_err;
  assign imp_req_fire[IMPORT_RECORDS]  = hrec_req_valid && hrec_req_ready && !drain;
  assign imp_req_start[IMPORT_RECORDS] = hrec_req_addr[9:6];
  assign imp_req_beats[IMPORT_RECORDS] = hrec_req_beats;
  assign imp_beat_fire[IMPORT_RECORDS] = hrec_valid && hrec_ready;
  assign imp_beat_err[IMPORT_RECORDS]  = hrec_err;
  assign imp_req_fire[IMPORT_BUILD]    = brd_req_valid && brd_req_ready && !drain;
  assign imp_req_start[IMPORT_BUILD]   = brd_req_addr[9:6];
  assign imp_req_beats[IMPORT_BUILD]   = brd_req_beats;
  assign imp_beat_fire[IMPORT_BUILD]   = brd_valid && brd_ready;
  assign imp_beat_err[IMPORT_BUILD]    = brd_err;

  always_comb begin
    for (int i = 0; i < IMPORTS; i++) begin
      imp_job_open[i] = imp_wr[i] != imp_rd[i];
      imp_burst_end[i] = imp_start_q[i][imp_rd[i]%IMPORT_Q] + imp_pos[i][3:0] == 4'd15 ||
          imp_pos[i] + 24'd1 == imp_beats_q[i][imp_rd[i]%IMPORT_Q];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IMPORTS; i++) begin
      if (!rst_n || drain) begin
        imp_wr[i]      <= 0;
        imp_rd[i]      <= 0;
        imp_pos[i]     <= '0;
        imp_err_run[i] <= 1'b0;
      end else begin
        if (imp_req_fire[i] && imp_req_beats[i] != 24'd0) begin
          imp_start_q[i][imp_wr[i]%IMPORT_Q] <= imp_req_start[i];
          imp_beats_q[i][imp_wr[i]%IMPORT_Q] <= imp_req_beats[i];
          imp_wr[i] <= imp_wr[i] + 1;
        end
        if (imp_beat_fire[i] && imp_job_open[i]) begin
          imp_err_run[i] <= imp_beat_err[i] && !imp_burst_end[i];
          if (imp_pos[i] + 24'd1 == imp_beats_q[i][imp_rd[i]%IMPORT_Q]) begin
            imp_pos[i] <= '0;
            imp_rd[i]  <= imp_rd[i] + 1;
          end else begin
            imp_pos[i] <= imp_pos[i] + 24'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      aload_open <= 1'b0;
      tload_open <= 1'b0;
      yload_open <= 1'b0;
      store_open <= 1'b0;
      build_open <= 1'b0;
    end else begin
      if (aload_req_valid && aload_req_ready) aload_open <= 1'b1;
      else if (aload_done) aload_open <= 1'b0;
      if (tload_req_valid && tload_req_ready) tload_open <= 1'b1;
      else if (tload_done) tload_open <= 1'b0;
      if (yload_req_valid && yload_req_ready) yload_open <= 1'b1;
      else if (yload_done) yload_open <= 1'b0;
      if (store_req_valid && store_req_ready) store_open <= 1'b1;
      else if (store_done) store_open <= 1'b0;
      if (build_accept) build_open <= 1'b1;
      else if (dma_wr_idle) build_open <= 1'b0;
    end
  end

  // A builder write job is open from its acceptance until the write path is
  // idle again, which it is not from the cycle after acceptance.
  assign build_accept = bwr_req_valid && bwr_req_ready && !drain;

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(m_axi_arvalid || m_axi_rready || m_axi_awvalid ||
      m_axi_wvalid || m_axi_bready || dfetch_req_ready || list_req_ready || aload_req_ready ||
      tload_req_ready || yload_req_ready || store_req_ready || sdata_ready || hidx_req_ready ||
      hrec_req_ready || desc_valid || list_valid || atom_wr_valid || table_wr_valid ||
      type_wr_valid || hidx_valid || hrec_valid || brd_req_ready || brd_valid || bwr_req_ready ||
      bwr_data_ready));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_ar_fixed :
  assert property (m_axi_arvalid |-> m_axi_arsize == AXI_SIZE_BEAT &&
      m_axi_arburst == AXI_BURST_INCR && !m_axi_arlock && m_axi_arcache == AXI_CACHE_MODIFIABLE &&
      m_axi_arprot == 3'b000 && m_axi_arqos == 4'b0000);
  a_ar_aligned :
  assert property (m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0 && m_axi_arlen <= 8'd15);
  a_ar_1k :
  assert property (m_axi_arvalid |-> int'(m_axi_araddr[9:6]) + int'(m_axi_arlen) <= 15);
  a_ar_4k :
  assert property (m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * 64 <= 4096);

  // Sixteen IDs, none reused while open, so at most 16 reads are outstanding.
  a_ar_id_free :
  assert property (ar_fire |-> !read_open[m_axi_arid]);
  a_r_id_open :
  assert property (r_fire |-> read_open[m_axi_rid]);
  a_r_last :
  assert property (r_fire |-> m_axi_rlast == (read_left[m_axi_rid] == 5'd1));
  a_rready_live :
  assert property ($past(rst_n) |-> m_axi_rready);

  // ==========================================================================
  // Write channels
  // ==========================================================================

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ));
  a_aw_fixed :
  assert property (m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == AXI_SIZE_BEAT &&
      m_axi_awburst == AXI_BURST_INCR && !m_axi_awlock && m_axi_awcache == AXI_CACHE_MODIFIABLE &&
      m_axi_awprot == 3'b000 && m_axi_awqos == 4'b0000);
  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen <= 8'd15);
  a_aw_1k :
  assert property (m_axi_awvalid |-> int'(m_axi_awaddr[9:6]) + int'(m_axi_awlen) <= 15);
  a_aw_4k :
  assert property (m_axi_awvalid |->
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * 64 <= 4096);
  a_aw_limit :
  assert property (aw_fire |-> writes_open < WRITES_MAX);
  a_b_expected :
  assert property (b_fire |-> writes_open > 0);

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_w_after_aw :
  assert property (m_axi_wvalid |-> burst_wr != burst_rd);
  a_w_last :
  assert property (m_axi_wvalid && burst_wr != burst_rd |->
      m_axi_wlast == (burst_beat == burst_len_q[burst_rd%BURST_Q]));

  // ==========================================================================
  // Clients
  // ==========================================================================

  // A stream beat offered is held until taken, unless a drain drops it.
  a_desc_hold :
  assert property (desc_valid && !desc_ready |=> drain || (desc_valid && $stable(desc_data)));
  a_list_hold :
  assert property (list_valid && !list_ready |=> drain || (list_valid && $stable(list_data)));

  // The neighbours hold their requests and store data in the same way.
  a_dfetch_req_hold :
  assert property (dfetch_req_valid && !dfetch_req_ready |=> drain || (dfetch_req_valid && $stable(
      {dfetch_req_addr, dfetch_req_beats}
  )));
  a_list_req_hold :
  assert property (list_req_valid && !list_req_ready |=> drain || (list_req_valid && $stable(
      {list_req_addr, list_req_beats, list_req_tag}
  )));
  a_hidx_req_hold :
  assert property (hidx_req_valid && !hidx_req_ready |=> drain || (hidx_req_valid && $stable(
      {hidx_req_addr, hidx_req_beats}
  )));
  a_hrec_req_hold :
  assert property (hrec_req_valid && !hrec_req_ready |=> drain || (hrec_req_valid && $stable(
      {hrec_req_addr, hrec_req_beats}
  )));
  a_sdata_hold :
  assert property (sdata_valid && !sdata_ready |=> drain || (sdata_valid && $stable(
      {sdata_data, sdata_strb}
  )));
  a_brd_req_hold :
  assert property (brd_req_valid && !brd_req_ready |=> drain || (brd_req_valid && $stable(
      {brd_req_addr, brd_req_beats}
  )));
  a_bwr_req_hold :
  assert property (bwr_req_valid && !bwr_req_ready |=> drain || (bwr_req_valid && $stable(
      {bwr_req_addr, bwr_req_beats}
  )));
  a_bwr_data_hold :
  assert property (bwr_data_valid && !bwr_data_ready |=> drain || (bwr_data_valid && $stable(
      {bwr_data, bwr_strb}
  )));

  // ==========================================================================
  // Import streams
  // ==========================================================================

  // Import jobs are whole beats from an aligned address, and each client has
  // one job at a time.
  a_hidx_req_shape :
  assert property (hidx_req_valid |-> hidx_req_addr[5:0] == 6'd0 && hidx_req_beats != 24'd0);
  a_hrec_req_shape :
  assert property (hrec_req_valid |-> hrec_req_addr[5:0] == 6'd0 && hrec_req_beats != 24'd0);
  a_hidx_one_job :
  assert property (imp_req_fire[IMPORT_INDEX] |=> !hidx_req_ready || drain);
  a_hrec_one_job :
  assert property (imp_req_fire[IMPORT_RECORDS] |=> !hrec_req_ready || drain);

  a_hidx_hold :
  assert property (hidx_valid && !hidx_ready |=> drain || (hidx_valid && $stable(
      {hidx_data, hidx_err}
  )));
  a_hrec_hold :
  assert property (hrec_valid && !hrec_ready |=> drain || (hrec_valid && $stable(
      {hrec_data, hrec_err}
  )));
  a_brd_hold :
  assert property (brd_valid && !brd_ready |=> drain || (brd_valid && $stable(
      {brd_data, brd_err}
  )));

  // Beats only for accepted jobs, and once a beat is marked, so is the rest
  // of its burst.
  a_hidx_beat_owed :
  assert property (imp_beat_fire[IMPORT_INDEX] |-> imp_job_open[IMPORT_INDEX]);
  a_hrec_beat_owed :
  assert property (imp_beat_fire[IMPORT_RECORDS] |-> imp_job_open[IMPORT_RECORDS]);
  a_hidx_error_sticky :
  assert property (imp_beat_fire[IMPORT_INDEX] && imp_err_run[IMPORT_INDEX] |-> hidx_err);
  a_hrec_error_sticky :
  assert property (imp_beat_fire[IMPORT_RECORDS] && imp_err_run[IMPORT_RECORDS] |-> hrec_err);

  // ==========================================================================
  // Builder streams
  // ==========================================================================

  // Builder reads behave as the import reads, one job at a time.
  a_brd_req_aligned :
  assert property (brd_req_valid |-> brd_req_addr[5:0] == 6'd0);
  a_brd_one_job :
  assert property (imp_req_fire[IMPORT_BUILD] |=> !brd_req_ready || drain);
  a_brd_beat_owed :
  assert property (imp_beat_fire[IMPORT_BUILD] |-> imp_job_open[IMPORT_BUILD]);
  a_brd_error_sticky :
  assert property (imp_beat_fire[IMPORT_BUILD] && imp_err_run[IMPORT_BUILD] |-> brd_err);

  // Builder and store writes never overlap: neither asks for a job while the
  // other has one, and each data stream is taken only inside its own job.
  a_bwr_req_aligned :
  assert property (bwr_req_valid |-> bwr_req_addr[5:0] == 6'd0);
  a_write_jobs_apart :
  assert property (!(store_req_valid && bwr_req_valid));
  a_store_outside_build :
  assert property (build_open |-> !store_req_valid);
  a_build_outside_store :
  assert property (store_open |-> !bwr_req_valid);
  a_bwr_data_in_job :
  assert property (bwr_data_valid && bwr_data_ready && !drain |-> build_open);
  a_sdata_outside_build :
  assert property (sdata_valid && sdata_ready && !drain |-> !build_open);
  a_store_done_not_build :
  assert property (build_open |-> !store_done);

  // Load writes and completions only inside their own job
  a_atom_write_open :
  assert property (atom_wr_valid |-> aload_open);
  a_atom_write_shape :
  assert property (atom_wr_valid |-> atom_wr_index[1:0] == 2'd0 &&
      (atom_wr_mask == 4'b0001 || atom_wr_mask == 4'b0011 || atom_wr_mask == 4'b0111 ||
       atom_wr_mask == 4'b1111));
  a_table_write_open :
  assert property (table_wr_valid |-> tload_open);
  a_type_write_open :
  assert property (type_wr_valid |-> yload_open);
  a_aload_done_open :
  assert property (aload_done |-> aload_open);
  a_tload_done_open :
  assert property (tload_done |-> tload_open);
  a_yload_done_open :
  assert property (yload_done |-> yload_open);
  a_store_done_open :
  assert property (store_done |-> store_open && writes_open == 0);

  // Nothing is delivered while draining.
  a_drain_quiet :
  assert property (drain |-> !(desc_valid || list_valid || atom_wr_valid || table_wr_valid ||
      type_wr_valid || aload_done || tload_done || yload_done || store_done || hidx_valid ||
      hrec_valid || brd_valid));

  // ==========================================================================
  // Errors and status
  // ==========================================================================

  a_err_client :
  assert property (dma_err_valid |->
      (dma_err_write ? dma_err_client == CLIENT_STORE : dma_err_client <= CLIENT_TYPE));
  a_err_tag :
  assert property (dma_err_valid && dma_err_tag != 4'd0 |-> !dma_err_write &&
      dma_err_client == CLIENT_LIST);
  a_idle_nothing_open :
  assert property (dma_idle |-> read_open == '0 && writes_open == 0 && !m_axi_arvalid &&
      !m_axi_awvalid && !m_axi_wvalid);
  a_idle_imports_done :
  assert property (dma_idle |-> !imp_job_open[IMPORT_INDEX] && !imp_job_open[IMPORT_RECORDS] &&
      !imp_job_open[IMPORT_BUILD] && !hidx_valid && !hrec_valid && !brd_valid);
  a_wr_idle_nothing_open :
  assert property (dma_wr_idle |-> writes_open == 0 && !m_axi_awvalid && !m_axi_wvalid);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_reads_16 :
  cover property (read_open == 16'hFFFF);
  c_writes_16 :
  cover property (writes_open == WRITES_MAX);
  c_read_error :
  cover property (dma_err_valid && !dma_err_write);
  c_write_error :
  cover property (dma_err_valid && dma_err_write);
  c_drain_reads_open :
  cover property (drain && read_open != '0);
  c_drain_writes_open :
  cover property (drain && m_axi_wvalid);
  c_hidx_error_beat :
  cover property (imp_beat_fire[IMPORT_INDEX] && hidx_err);
  c_hrec_error_beat :
  cover property (imp_beat_fire[IMPORT_RECORDS] && hrec_err);
  c_import_streams_together :
  cover property (imp_beat_fire[IMPORT_INDEX] && imp_beat_fire[IMPORT_RECORDS]);
  c_drain_import_open :
  cover property (drain && imp_job_open[IMPORT_RECORDS]);
  c_brd_error_beat :
  cover property (imp_beat_fire[IMPORT_BUILD] && brd_err);
  c_build_write_error :
  cover property (dma_err_valid && dma_err_write && build_open);
  c_drain_build_write :
  cover property (drain && build_open && m_axi_wvalid);

endmodule
