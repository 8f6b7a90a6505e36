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
  logic [ 4:0] read_left   [     16];

  // Write bursts addressed and not answered, lengths of bursts awaiting data
  int          writes_open;
  logic [ 3:0] burst_len_q [BURST_Q];
  int          burst_wr;
  int          burst_rd;
  logic [ 3:0] burst_beat;

  // Jobs accepted and not finished
  logic        aload_open;
  logic        tload_open;
  logic        yload_open;
  logic        store_open;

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

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      aload_open <= 1'b0;
      tload_open <= 1'b0;
      yload_open <= 1'b0;
      store_open <= 1'b0;
    end else begin
      if (aload_req_valid && aload_req_ready) aload_open <= 1'b1;
      else if (aload_done) aload_open <= 1'b0;
      if (tload_req_valid && tload_req_ready) tload_open <= 1'b1;
      else if (tload_done) tload_open <= 1'b0;
      if (yload_req_valid && yload_req_ready) yload_open <= 1'b1;
      else if (yload_done) yload_open <= 1'b0;
      if (store_req_valid && store_req_ready) store_open <= 1'b1;
      else if (store_done) store_open <= 1'b0;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(m_axi_arvalid || m_axi_rready || m_axi_awvalid ||
      m_axi_wvalid || m_axi_bready || dfetch_req_ready || list_req_ready || aload_req_ready ||
      tload_req_ready || yload_req_ready || store_req_ready || sdata_ready || desc_valid ||
      list_valid || atom_wr_valid || table_wr_valid || type_wr_valid));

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
  a_sdata_hold :
  assert property (sdata_valid && !sdata_ready |=> drain || (sdata_valid && $stable(
      {sdata_data, sdata_strb}
  )));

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
      type_wr_valid || aload_done || tload_done || yload_done || store_done));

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

endmodule
