// ============================================================================
// vmd_dma.v : memory DMA, AXI4 master for loads and stores
// ============================================================================

module vmd_dma (
    clk,
    rst_n,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    dfetch_req_valid,
    dfetch_req_ready,
    dfetch_req_addr,
    dfetch_req_beats,
    desc_valid,
    desc_ready,
    desc_data,
    list_req_valid,
    list_req_ready,
    list_req_addr,
    list_req_beats,
    list_req_tag,
    list_valid,
    list_ready,
    list_data,
    aload_req_valid,
    aload_req_ready,
    aload_req_addr,
    aload_req_count,
    aload_done,
    atom_wr_valid,
    atom_wr_index,
    atom_wr_mask,
    atom_wr_data,
    tload_req_valid,
    tload_req_ready,
    tload_req_addr,
    tload_req_slot,
    tload_done,
    table_wr_valid,
    table_wr_slot,
    table_wr_seg,
    table_wr_data,
    yload_req_valid,
    yload_req_ready,
    yload_req_addr,
    yload_req_ntypes,
    yload_done,
    type_wr_valid,
    type_wr_index,
    type_wr_data,
    store_req_valid,
    store_req_ready,
    store_req_addr,
    store_req_beats,
    store_done,
    sdata_valid,
    sdata_ready,
    sdata_data,
    sdata_strb,
    hidx_req_valid,
    hidx_req_ready,
    hidx_req_addr,
    hidx_req_beats,
    hidx_valid,
    hidx_ready,
    hidx_data,
    hidx_err,
    hrec_req_valid,
    hrec_req_ready,
    hrec_req_addr,
    hrec_req_beats,
    hrec_valid,
    hrec_ready,
    hrec_data,
    hrec_err,
    brd_req_valid,
    brd_req_ready,
    brd_req_addr,
    brd_req_beats,
    brd_valid,
    brd_ready,
    brd_data,
    brd_err,
    bwr_req_valid,
    bwr_req_ready,
    bwr_req_addr,
    bwr_req_beats,
    bwr_data_valid,
    bwr_data_ready,
    bwr_data,
    bwr_strb,
    drain,
    dma_idle,
    dma_wr_idle,
    dma_err_valid,
    dma_err_write,
    dma_err_client,
    dma_err_tag
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam CLIENTS = 8;
  localparam CLIENT_W = 3;
  localparam CLIENT_DESC = 0;
  localparam CLIENT_LIST = 1;
  localparam CLIENT_ATOM = 2;
  localparam CLIENT_TYPE = 4;
  localparam CLIENT_HIDX = 5;
  localparam CLIENT_HREC = 6;
  localparam CLIENT_BUILD = 7;
  // Write errors report client code 5, which import reads never report.
  localparam CLIENT_STORE = 3'd5;
  localparam LOADERS = 3;
  localparam STREAMS = 3;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  // Read address and data channels
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [BEAT_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  // Beats are counted per slot, so the last flag is only checked.
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Write channels
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [ADDR_W-1:0] m_axi_awaddr;
  output wire [AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [BEAT_W-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // Every write uses ID 0.
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // Descriptor fetch
  input wire dfetch_req_valid;
  output wire dfetch_req_ready;
  input wire [ADDR_W-1:0] dfetch_req_addr;
  input wire [JOB_BEATS_W-1:0] dfetch_req_beats;
  output wire desc_valid;
  input wire desc_ready;
  output wire [BEAT_W-1:0] desc_data;

  // List read
  input wire list_req_valid;
  output wire list_req_ready;
  input wire [ADDR_W-1:0] list_req_addr;
  input wire [JOB_BEATS_W-1:0] list_req_beats;
  input wire [LIST_TAG_W-1:0] list_req_tag;
  output wire list_valid;
  input wire list_ready;
  output wire [BEAT_W-1:0] list_data;

  // Atom load
  input wire aload_req_valid;
  output wire aload_req_ready;
  input wire [ADDR_W-1:0] aload_req_addr;
  input wire [ATOM_CNT_W-1:0] aload_req_count;
  output wire aload_done;
  output wire atom_wr_valid;
  output wire [ATOM_W-1:0] atom_wr_index;
  output wire [RECS_PER_BEAT-1:0] atom_wr_mask;
  output wire [BEAT_W-1:0] atom_wr_data;

  // Table load
  input wire tload_req_valid;
  output wire tload_req_ready;
  input wire [ADDR_W-1:0] tload_req_addr;
  input wire [SLOT_W-1:0] tload_req_slot;
  output wire tload_done;
  output wire table_wr_valid;
  output wire [SLOT_W-1:0] table_wr_slot;
  output wire [SEG_IDX_W-1:0] table_wr_seg;
  output wire [SEG_W-1:0] table_wr_data;

  // Type load
  input wire yload_req_valid;
  output wire yload_req_ready;
  input wire [ADDR_W-1:0] yload_req_addr;
  input wire [NTYPES_W-1:0] yload_req_ntypes;
  output wire yload_done;
  output wire type_wr_valid;
  output wire [TYPE_IDX_W-1:0] type_wr_index;
  output wire [TYPE_ENTRY_W-1:0] type_wr_data;

  // Store
  input wire store_req_valid;
  output wire store_req_ready;
  input wire [ADDR_W-1:0] store_req_addr;
  input wire [JOB_BEATS_W-1:0] store_req_beats;
  output wire store_done;
  input wire sdata_valid;
  output wire sdata_ready;
  input wire [BEAT_W-1:0] sdata_data;
  input wire [STRB_W-1:0] sdata_strb;

  // Import index list read
  input wire hidx_req_valid;
  output wire hidx_req_ready;
  input wire [ADDR_W-1:0] hidx_req_addr;
  input wire [JOB_BEATS_W-1:0] hidx_req_beats;
  output wire hidx_valid;
  input wire hidx_ready;
  output wire [BEAT_W-1:0] hidx_data;
  output wire hidx_err;

  // Import record read
  input wire hrec_req_valid;
  output wire hrec_req_ready;
  input wire [ADDR_W-1:0] hrec_req_addr;
  input wire [JOB_BEATS_W-1:0] hrec_req_beats;
  output wire hrec_valid;
  input wire hrec_ready;
  output wire [BEAT_W-1:0] hrec_data;
  output wire hrec_err;

  // Builder read
  input wire brd_req_valid;
  output wire brd_req_ready;
  input wire [ADDR_W-1:0] brd_req_addr;
  input wire [JOB_BEATS_W-1:0] brd_req_beats;
  output wire brd_valid;
  input wire brd_ready;
  output wire [BEAT_W-1:0] brd_data;
  output wire brd_err;

  // Builder write
  input wire bwr_req_valid;
  output wire bwr_req_ready;
  input wire [ADDR_W-1:0] bwr_req_addr;
  input wire [JOB_BEATS_W-1:0] bwr_req_beats;
  input wire bwr_data_valid;
  output wire bwr_data_ready;
  input wire [BEAT_W-1:0] bwr_data;
  input wire [STRB_W-1:0] bwr_strb;

  // Drain, status and errors
  input wire drain;
  output wire dma_idle;
  output wire dma_wr_idle;
  output wire dma_err_valid;
  output wire dma_err_write;
  output wire [CLIENT_W-1:0] dma_err_client;
  output wire [LIST_TAG_W-1:0] dma_err_tag;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  wire [            CLIENTS-1:0] job_valid;
  wire [            CLIENTS-1:0] job_ready;
  wire [     CLIENTS*ADDR_W-1:0] job_addr;
  wire [CLIENTS*JOB_BEATS_W-1:0] job_beats;
  wire [            LOADERS-1:0] load_job_valid;
  wire [     LOADERS*ADDR_W-1:0] load_job_addr;
  wire [LOADERS*JOB_BEATS_W-1:0] load_job_beats;
  wire [            STREAMS-1:0] stream_job_valid;
  wire [     STREAMS*ADDR_W-1:0] stream_job_addr;
  wire [STREAMS*JOB_BEATS_W-1:0] stream_job_beats;
  wire [            CLIENTS-1:0] client_take;
  wire                           beat_valid;
  wire [           CLIENT_W-1:0] beat_client;
  wire [             BEAT_W-1:0] beat_data;
  wire                           beat_err;
  wire                           rd_err_valid;
  wire [           CLIENT_W-1:0] rd_err_client;
  wire [         LIST_TAG_W-1:0] rd_err_tag;
  wire                           rd_idle;
  wire                           wr_err_valid;
  wire                           wr_idle;
  wire                           clients_idle;

  // Write job and data, from the store or the builder
  wire                           wr_req_valid;
  wire                           wr_req_ready;
  wire [             ADDR_W-1:0] wr_req_addr;
  wire [        JOB_BEATS_W-1:0] wr_req_beats;
  wire                           wr_done;
  wire                           wr_data_valid;
  wire                           wr_data_ready;
  wire [             BEAT_W-1:0] wr_data;
  wire [             STRB_W-1:0] wr_strb;
  wire                           store_take;
  wire                           build_take;
  wire                           build_pick;
  reg                            build_owner_reg;

  reg                            err_valid_reg;
  reg                            err_write_reg;
  reg  [           CLIENT_W-1:0] err_client_reg;
  reg  [         LIST_TAG_W-1:0] err_tag_reg;
  reg                            wr_err_pend_reg;

  // ==========================================================================
  // Fixed AXI fields
  // ==========================================================================

  assign m_axi_arsize     = AXI_SIZE_BEAT;
  assign m_axi_arburst    = AXI_BURST_INCR;
  assign m_axi_arlock     = 1'b0;
  assign m_axi_arcache    = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot     = 3'b000;
  assign m_axi_arqos      = 4'b0000;
  assign m_axi_awid       = {AXI_ID_W{1'b0}};
  assign m_axi_awsize     = AXI_SIZE_BEAT;
  assign m_axi_awburst    = AXI_BURST_INCR;
  assign m_axi_awlock     = 1'b0;
  assign m_axi_awcache    = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot     = 3'b000;
  assign m_axi_awqos      = 4'b0000;

  // ==========================================================================
  // Read jobs
  // ==========================================================================

  assign stream_job_valid = {brd_req_valid, hrec_req_valid, hidx_req_valid};
  assign stream_job_addr  = {brd_req_addr, hrec_req_addr, hidx_req_addr};
  assign stream_job_beats = {brd_req_beats, hrec_req_beats, hidx_req_beats};
  assign job_valid        = {stream_job_valid, load_job_valid, list_req_valid, dfetch_req_valid};
  assign job_addr         = {stream_job_addr, load_job_addr, list_req_addr, dfetch_req_addr};
  assign job_beats        = {stream_job_beats, load_job_beats, list_req_beats, dfetch_req_beats};
  assign dfetch_req_ready = job_ready[CLIENT_DESC];
  assign list_req_ready   = job_ready[CLIENT_LIST];
  assign hidx_req_ready   = job_ready[CLIENT_HIDX];
  assign hrec_req_ready   = job_ready[CLIENT_HREC];
  assign brd_req_ready    = job_ready[CLIENT_BUILD];

  vmd_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .drain        (drain),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_addr     (job_addr),
      .job_beats    (job_beats),
      .job_tag      (list_req_tag),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .client_take  (client_take),
      .beat_valid   (beat_valid),
      .beat_client  (beat_client),
      .beat_data    (beat_data),
      .beat_err     (beat_err),
      .err_valid    (rd_err_valid),
      .err_client   (rd_err_client),
      .err_tag      (rd_err_tag),
      .rd_idle      (rd_idle)
  );

  // ==========================================================================
  // Client buffers and loaders
  // ==========================================================================

  vmd_dma_clients u_clients (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .beat_valid      (beat_valid),
      .beat_client     (beat_client),
      .beat_data       (beat_data),
      .beat_err        (beat_err),
      .client_take     (client_take),
      .load_job_valid  (load_job_valid),
      .load_job_ready  (job_ready[CLIENT_TYPE:CLIENT_ATOM]),
      .load_job_addr   (load_job_addr),
      .load_job_beats  (load_job_beats),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_data       (desc_data),
      .list_valid      (list_valid),
      .list_ready      (list_ready),
      .list_data       (list_data),
      .aload_req_valid (aload_req_valid),
      .aload_req_ready (aload_req_ready),
      .aload_req_addr  (aload_req_addr),
      .aload_req_count (aload_req_count),
      .aload_done      (aload_done),
      .atom_wr_valid   (atom_wr_valid),
      .atom_wr_index   (atom_wr_index),
      .atom_wr_mask    (atom_wr_mask),
      .atom_wr_data    (atom_wr_data),
      .tload_req_valid (tload_req_valid),
      .tload_req_ready (tload_req_ready),
      .tload_req_addr  (tload_req_addr),
      .tload_req_slot  (tload_req_slot),
      .tload_done      (tload_done),
      .table_wr_valid  (table_wr_valid),
      .table_wr_slot   (table_wr_slot),
      .table_wr_seg    (table_wr_seg),
      .table_wr_data   (table_wr_data),
      .yload_req_valid (yload_req_valid),
      .yload_req_ready (yload_req_ready),
      .yload_req_addr  (yload_req_addr),
      .yload_req_ntypes(yload_req_ntypes),
      .yload_done      (yload_done),
      .type_wr_valid   (type_wr_valid),
      .type_wr_index   (type_wr_index),
      .type_wr_data    (type_wr_data),
      .hidx_valid      (hidx_valid),
      .hidx_ready      (hidx_ready),
      .hidx_data       (hidx_data),
      .hidx_err        (hidx_err),
      .hrec_valid      (hrec_valid),
      .hrec_ready      (hrec_ready),
      .hrec_data       (hrec_data),
      .hrec_err        (hrec_err),
      .brd_valid       (brd_valid),
      .brd_ready       (brd_ready),
      .brd_data        (brd_data),
      .brd_err         (brd_err),
      .clients_idle    (clients_idle)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================

  // Store and builder jobs never overlap, so the job is taken from whichever
  // asks, and its data from the owner of the job accepted last. During a
  // drain both data streams are taken and dropped.
  //
  // A builder job may follow another builder job before its responses are
  // back, and is combined with it, since the list is written back to back.
  // The owner changes only on an idle write path, because the data of the
  // bursts still queued belongs to the old owner. A store job keeps waiting
  // for an idle write path, as its done pulse closes the whole job.
  assign store_take      = drain || wr_idle;
  assign build_take      = drain || wr_idle || build_owner_reg;
  assign build_pick      = bwr_req_valid && build_take;
  assign wr_req_valid    = build_pick || (store_req_valid && store_take);
  assign wr_req_addr     = build_pick ? bwr_req_addr : store_req_addr;
  assign wr_req_beats    = build_pick ? bwr_req_beats : store_req_beats;
  assign store_req_ready = wr_req_ready && store_take;
  assign bwr_req_ready   = wr_req_ready && build_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      build_owner_reg <= 1'b0;
    end else if (wr_req_valid && wr_req_ready && !drain) begin
      build_owner_reg <= build_pick;
    end
  end

  assign wr_data_valid  = build_owner_reg ? bwr_data_valid : sdata_valid;
  assign wr_data        = build_owner_reg ? bwr_data : sdata_data;
  assign wr_strb        = build_owner_reg ? bwr_strb : sdata_strb;
  assign sdata_ready    = wr_data_ready && (drain || !build_owner_reg);
  assign bwr_data_ready = wr_data_ready && (drain || build_owner_reg);
  assign store_done     = wr_done && !build_owner_reg;

  vmd_dma_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain          (drain),
      .combine_en     (build_owner_reg),
      .store_req_valid(wr_req_valid),
      .store_req_ready(wr_req_ready),
      .store_req_addr (wr_req_addr),
      .store_req_beats(wr_req_beats),
      .store_done     (wr_done),
      .sdata_valid    (wr_data_valid),
      .sdata_ready    (wr_data_ready),
      .sdata_data     (wr_data),
      .sdata_strb     (wr_strb),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .err_valid      (wr_err_valid),
      .wr_idle        (wr_idle)
  );

  // ==========================================================================
  // Error report and status
  // ==========================================================================

  // A write error that meets a read error waits one cycle. Write errors that
  // pile up behind read errors merge into one report.
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      wr_err_pend_reg <= 1'b0;
    end else begin
      err_valid_reg <= rd_err_valid || wr_err_valid || wr_err_pend_reg;
      if (rd_err_valid) begin
        wr_err_pend_reg <= wr_err_pend_reg || wr_err_valid;
      end else begin
        wr_err_pend_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_err_valid) begin
      err_write_reg  <= 1'b0;
      err_client_reg <= rd_err_client;
      err_tag_reg    <= rd_err_tag;
    end else begin
      err_write_reg  <= 1'b1;
      err_client_reg <= CLIENT_STORE;
      err_tag_reg    <= {LIST_TAG_W{1'b0}};
    end
  end

  assign dma_err_valid  = err_valid_reg;
  assign dma_err_write  = err_write_reg;
  assign dma_err_client = err_client_reg;
  assign dma_err_tag    = err_tag_reg;

  assign dma_idle       = rd_idle && clients_idle && wr_idle && !wr_err_pend_reg;
  assign dma_wr_idle    = wr_idle;

endmodule
