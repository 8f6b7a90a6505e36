// ============================================================================
// vmd_dma_wr.v : write bursts, write data and responses
// ============================================================================

module vmd_dma_wr (
    clk,
    rst_n,
    drain,
    combine_en,
    store_req_valid,
    store_req_ready,
    store_req_addr,
    store_req_beats,
    store_done,
    sdata_valid,
    sdata_ready,
    sdata_data,
    sdata_strb,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    err_valid,
    wr_idle
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam BEAT_IDX_W = 4;
  localparam BEAT_CNT_W = 5;
  localparam BURSTS_MAX = 16;
  localparam BURST_CNT_W = 5;
  localparam BLOCK_LSB = 10;
  localparam BLOCK_LO_W = 32 - BLOCK_LSB;
  localparam BLOCK_HI_W = ADDR_W - 32;
  localparam COMBINE_BEATS = 4;
  localparam COMBINE_BURSTS = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire combine_en;

  // Store job and data
  input wire store_req_valid;
  output wire store_req_ready;
  // Addresses are beat aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDR_W-1:0] store_req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [JOB_BEATS_W-1:0] store_req_beats;
  output wire store_done;
  input wire sdata_valid;
  output wire sdata_ready;
  input wire [BEAT_W-1:0] sdata_data;
  input wire [STRB_W-1:0] sdata_strb;

  // Write channels
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [BEAT_W-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  output wire err_valid;
  output wire wr_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Store job
  reg                    job_active_reg;
  reg  [ BLOCK_HI_W-1:0] job_hi_reg;
  reg  [ BLOCK_LO_W-1:0] job_lo_reg;
  reg  [ BEAT_IDX_W-1:0] job_beat_reg;
  reg  [JOB_BEATS_W-1:0] job_left_reg;
  reg  [BURST_CNT_W-1:0] bursts_reg;
  reg                    store_done_reg;

  // Address stage with a skid entry
  reg                    aw_out_valid_reg;
  reg  [     ADDR_W-1:0] aw_out_addr_reg;
  reg  [ BEAT_IDX_W-1:0] aw_out_len_reg;
  reg                    aw_skid_valid_reg;
  reg  [     ADDR_W-1:0] aw_skid_addr_reg;
  reg  [ BEAT_IDX_W-1:0] aw_skid_len_reg;

  // Data stage with a skid entry
  reg  [ BEAT_IDX_W-1:0] w_beat_reg;
  reg                    w_out_valid_reg;
  reg  [     BEAT_W-1:0] w_out_data_reg;
  reg  [     STRB_W-1:0] w_out_strb_reg;
  reg                    w_out_last_reg;
  reg                    w_skid_valid_reg;
  reg  [     BEAT_W-1:0] w_skid_data_reg;
  reg  [     STRB_W-1:0] w_skid_strb_reg;
  reg                    w_skid_last_reg;

  // Responses
  reg                    bready_reg;
  reg                    err_valid_reg;

  // Burst sizing
  wire [ BEAT_CNT_W-1:0] to_boundary;
  wire                   burst_short;
  wire [ BEAT_CNT_W-1:0] burst_len;
  wire [JOB_BEATS_W-1:0] left_after;
  wire                   job_open;
  wire                   job_combine;
  wire                   tail_hold;
  wire                   job_accept;
  wire                   aw_push;
  wire                   aw_push_ready;
  wire [     ADDR_W-1:0] aw_push_addr;
  wire [ BEAT_IDX_W-1:0] aw_push_len;
  wire                   aw_fire;
  wire                   b_fire;
  wire                   b_count;

  // Burst lengths between address and data, ready and count for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   len_push_ready;
  wire [BURST_CNT_W-1:0] len_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   len_valid;
  wire [ BEAT_IDX_W-1:0] len_head;
  wire                   w_push_ready;
  wire                   w_take;
  wire                   w_push;
  wire                   w_last;
  wire [     BEAT_W-1:0] w_push_data;
  wire [     STRB_W-1:0] w_push_strb;

  // ==========================================================================
  // Store job and address issue
  // ==========================================================================

  // Bursts end on 1 KB boundaries.
  assign to_boundary = SLOT_BEATS[BEAT_CNT_W-1:0] - {1'b0, job_beat_reg};
  assign burst_short = (job_left_reg[JOB_BEATS_W-1:BEAT_CNT_W] == 0) &&
      (job_left_reg[BEAT_CNT_W-1:0] < to_boundary);
  assign burst_len = burst_short ? job_left_reg[BEAT_CNT_W-1:0] : to_boundary;
  assign left_after = job_left_reg - {{(JOB_BEATS_W - BEAT_CNT_W) {1'b0}}, burst_len};
  assign aw_push_addr = {job_hi_reg, job_lo_reg, job_beat_reg, {BEAT_BYTES_LOG2{1'b0}}};
  assign aw_push_len = burst_len[BEAT_IDX_W-1:0] - 1'b1;
  assign aw_push_ready = !aw_skid_valid_reg;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_count = b_fire && (bursts_reg != 0);

  // The next job is taken once every burst of the current one has been
  // addressed, so jobs in a row overlap the responses of those before them.
  // Only the last job accepted reports done.
  assign wr_idle = !job_active_reg && (bursts_reg == 0);
  assign job_open = job_active_reg && (job_left_reg != 0);
  assign store_req_ready = rst_n && (drain || !job_open || (combine_en && !aw_push));
  assign job_accept = store_req_valid && store_req_ready && !drain;
  assign job_combine = job_accept && job_open;

  // With combining, jobs arrive back to back in address order and extend the
  // open job. A short tail then waits for more beats while enough bursts are
  // outstanding, because a client handing over one beat at a time would
  // otherwise hold every burst slot for a full write latency with one beat.
  assign tail_hold = combine_en && burst_short &&
      (job_left_reg[BEAT_CNT_W-1:0] < COMBINE_BEATS[BEAT_CNT_W-1:0]) &&
      (bursts_reg >= COMBINE_BURSTS[BURST_CNT_W-1:0]);

  // Every burst counts from its address until its response, at most 16.
  assign aw_push = job_active_reg && (job_left_reg != 0) && aw_push_ready &&
      (bursts_reg != BURSTS_MAX[BURST_CNT_W-1:0]) && !tail_hold && !drain;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg <= 1'b0;
      job_left_reg   <= {JOB_BEATS_W{1'b0}};
      store_done_reg <= 1'b0;
    end else if (drain) begin
      job_active_reg <= 1'b0;
      store_done_reg <= 1'b0;
    end else begin
      store_done_reg <= 1'b0;
      if (job_combine) begin
        job_left_reg <= job_left_reg + store_req_beats;
      end else if (job_accept) begin
        job_active_reg <= 1'b1;
        job_left_reg   <= store_req_beats;
        job_hi_reg     <= store_req_addr[ADDR_W-1:32];
        job_lo_reg     <= store_req_addr[31:BLOCK_LSB];
        job_beat_reg   <= store_req_addr[BLOCK_LSB-1:BEAT_BYTES_LOG2];
      end else if (aw_push) begin
        job_left_reg <= left_after;
        job_beat_reg <= {BEAT_IDX_W{1'b0}};
        job_lo_reg   <= job_lo_reg + 1'b1;
        if (&job_lo_reg) begin
          job_hi_reg <= job_hi_reg + 1'b1;
        end
      end else if (job_active_reg && job_left_reg == 0 && bursts_reg == 0) begin
        job_active_reg <= 1'b0;
        store_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_reg <= {BURST_CNT_W{1'b0}};
    end else if (aw_push && !b_count) begin
      bursts_reg <= bursts_reg + 1'b1;
    end else if (!aw_push && b_count) begin
      bursts_reg <= bursts_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_out_valid_reg  <= 1'b0;
      aw_out_len_reg    <= {BEAT_IDX_W{1'b0}};
      aw_skid_valid_reg <= 1'b0;
    end else if (!aw_out_valid_reg || m_axi_awready) begin
      if (aw_skid_valid_reg) begin
        aw_out_valid_reg  <= 1'b1;
        aw_out_addr_reg   <= aw_skid_addr_reg;
        aw_out_len_reg    <= aw_skid_len_reg;
        aw_skid_valid_reg <= 1'b0;
      end else begin
        aw_out_valid_reg <= aw_push;
        aw_out_addr_reg  <= aw_push_addr;
        if (aw_push) begin
          aw_out_len_reg <= aw_push_len;
        end
      end
    end else if (aw_push) begin
      aw_skid_valid_reg <= 1'b1;
      aw_skid_addr_reg  <= aw_push_addr;
      aw_skid_len_reg   <= aw_push_len;
    end
  end

  assign m_axi_awvalid = rst_n && aw_out_valid_reg;
  assign m_axi_awaddr  = aw_out_addr_reg;
  assign m_axi_awlen   = {{(AXI_LEN_W - BEAT_IDX_W) {1'b0}}, aw_out_len_reg};

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Data of a burst is sent only after its address has been accepted. At most
  // 16 bursts are outstanding, so the length queue never fills.
  vmd_fifo #(
      .WIDTH(BEAT_IDX_W),
      .DEPTH(BURSTS_MAX),
      .CNT_W(BURST_CNT_W)
  ) u_len_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (len_push_ready),
      .in_data  (aw_out_len_reg),
      .out_valid(len_valid),
      .out_ready(w_push && w_last),
      .out_data (len_head),
      .count    (len_count)
  );

  // During drain the scatter stream is taken and dropped, and the bursts
  // already addressed are finished with their strobes low.
  assign sdata_ready  = rst_n && (drain || w_take);
  assign w_push_ready = !w_skid_valid_reg;
  assign w_take       = len_valid && w_push_ready;
  assign w_push       = w_take && (drain || sdata_valid);
  assign w_last       = (w_beat_reg == len_head);
  assign w_push_data  = drain ? {BEAT_W{1'b0}} : sdata_data;
  assign w_push_strb  = drain ? {STRB_W{1'b0}} : sdata_strb;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= {BEAT_IDX_W{1'b0}};
    end else if (w_push) begin
      w_beat_reg <= w_last ? {BEAT_IDX_W{1'b0}} : w_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_out_valid_reg  <= 1'b0;
      w_out_strb_reg   <= {STRB_W{1'b0}};
      w_out_last_reg   <= 1'b0;
      w_skid_valid_reg <= 1'b0;
    end else begin
      if (!w_out_valid_reg || m_axi_wready) begin
        if (w_skid_valid_reg) begin
          w_out_valid_reg  <= 1'b1;
          w_out_data_reg   <= w_skid_data_reg;
          w_out_strb_reg   <= drain ? {STRB_W{1'b0}} : w_skid_strb_reg;
          w_out_last_reg   <= w_skid_last_reg;
          w_skid_valid_reg <= 1'b0;
        end else begin
          w_out_valid_reg <= w_push;
          w_out_data_reg  <= w_push_data;
          if (w_push) begin
            w_out_strb_reg <= w_push_strb;
            w_out_last_reg <= w_last;
          end
        end
      end else if (w_push) begin
        w_skid_valid_reg <= 1'b1;
        w_skid_data_reg  <= w_push_data;
        w_skid_strb_reg  <= w_push_strb;
        w_skid_last_reg  <= w_last;
      end else if (drain) begin
        w_skid_strb_reg <= {STRB_W{1'b0}};
      end
    end
  end

  assign m_axi_wvalid = rst_n && w_out_valid_reg;
  assign m_axi_wdata  = w_out_data_reg;
  assign m_axi_wstrb  = w_out_strb_reg;
  assign m_axi_wlast  = w_out_last_reg;

  // ==========================================================================
  // Responses
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg    <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
      err_valid_reg <= b_count && !drain &&
          (m_axi_bresp == AXI_RESP_SLVERR || m_axi_bresp == AXI_RESP_DECERR);
    end
  end

  assign m_axi_bready = rst_n && bready_reg;
  assign store_done   = store_done_reg && rst_n && !drain;
  assign err_valid    = err_valid_reg;

endmodule
