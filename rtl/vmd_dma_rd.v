// ============================================================================
// vmd_dma_rd.v : read slots, landing RAM and beat delivery
// ============================================================================

module vmd_dma_rd (
    clk,
    rst_n,
    drain,
    job_valid,
    job_ready,
    job_addr,
    job_beats,
    job_tag,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rvalid,
    m_axi_rready,
    client_take,
    beat_valid,
    beat_client,
    beat_data,
    beat_err,
    err_valid,
    err_client,
    err_tag,
    rd_idle
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam CLIENTS = 8;
  localparam CLIENT_W = 3;
  localparam CLIENT_LIST = 1;
  localparam CLIENT_HIDX = 5;
  localparam CLIENT_HREC = 6;
  localparam CLIENT_BUILD = 7;
  localparam CLIENT_SLOTS = 4;
  localparam HREC_SLOTS = READ_SLOTS - 2;
  localparam BUILD_SLOTS = READ_SLOTS - 1;
  localparam CLIENT_CNT_W = 4;
  localparam SLOT_IDX_W = 4;
  localparam BEAT_IDX_W = 4;
  localparam BEAT_CNT_W = 5;
  localparam ORDER_CNT_W = 5;
  localparam LAND_DEPTH = READ_SLOTS * SLOT_BEATS;
  localparam LAND_ADDR_W = SLOT_IDX_W + BEAT_IDX_W;
  localparam BLOCK_LSB = 10;
  localparam BLOCK_LO_W = 32 - BLOCK_LSB;
  localparam BLOCK_HI_W = ADDR_W - 32;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire drain;

  // Read jobs
  input wire [CLIENTS-1:0] job_valid;
  output wire [CLIENTS-1:0] job_ready;
  input wire [CLIENTS*ADDR_W-1:0] job_addr;
  input wire [CLIENTS*JOB_BEATS_W-1:0] job_beats;
  input wire [LIST_TAG_W-1:0] job_tag;

  // Read address and data channels
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [ADDR_W-1:0] m_axi_araddr;
  output wire [AXI_LEN_W-1:0] m_axi_arlen;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [BEAT_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // Delivery to the client stages
  input wire [CLIENTS-1:0] client_take;
  output wire beat_valid;
  output wire [CLIENT_W-1:0] beat_client;
  output wire [BEAT_W-1:0] beat_data;
  output wire beat_err;

  // Errors and status
  output wire err_valid;
  output wire [CLIENT_W-1:0] err_client;
  output wire [LIST_TAG_W-1:0] err_tag;
  output wire rd_idle;

  integer c;
  integer s;
  genvar g;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Job registers
  reg  [           CLIENTS-1:0] job_active_reg;
  reg  [        BLOCK_HI_W-1:0] job_hi_reg        [   0:CLIENTS-1];
  reg  [        BLOCK_LO_W-1:0] job_lo_reg        [   0:CLIENTS-1];
  reg  [        BEAT_IDX_W-1:0] job_beat_reg      [   0:CLIENTS-1];
  reg  [       JOB_BEATS_W-1:0] job_left_reg      [   0:CLIENTS-1];
  reg  [        LIST_TAG_W-1:0] list_tag_reg;

  // Slot table
  reg  [        READ_SLOTS-1:0] slot_busy_reg;
  reg  [        READ_SLOTS-1:0] slot_discard_reg;
  reg  [        READ_SLOTS-1:0] slot_err_reg;
  reg  [        READ_SLOTS-1:0] slot_full_reg;
  reg  [        READ_SLOTS-1:0] slot_import_reg;
  reg  [        BEAT_IDX_W-1:0] slot_err_beat_reg [0:READ_SLOTS-1];
  reg  [        LIST_TAG_W-1:0] slot_tag_reg      [0:READ_SLOTS-1];
  reg  [          CLIENT_W-1:0] slot_client_reg   [0:READ_SLOTS-1];
  reg  [        BEAT_IDX_W-1:0] slot_last_reg     [0:READ_SLOTS-1];
  reg  [        BEAT_CNT_W-1:0] slot_wr_cnt_reg   [0:READ_SLOTS-1];
  reg  [        BEAT_IDX_W-1:0] slot_rd_cnt_reg   [0:READ_SLOTS-1];
  reg  [      CLIENT_CNT_W-1:0] client_cnt_reg    [   0:CLIENTS-1];

  // Address channel stage and skid
  reg                           ar_out_valid_reg;
  reg  [        SLOT_IDX_W-1:0] ar_out_id_reg;
  reg  [            ADDR_W-1:0] ar_out_addr_reg;
  reg  [        BEAT_IDX_W-1:0] ar_out_len_reg;
  reg                           ar_skid_valid_reg;
  reg  [        SLOT_IDX_W-1:0] ar_skid_id_reg;
  reg  [            ADDR_W-1:0] ar_skid_addr_reg;
  reg  [        BEAT_IDX_W-1:0] ar_skid_len_reg;

  // Read data input stage
  reg                           rready_reg;
  reg                           r_valid_reg;
  reg  [        SLOT_IDX_W-1:0] r_id_reg;
  reg  [            BEAT_W-1:0] r_data_reg;
  reg                           r_err_reg;

  // Delivery stage
  reg                           beat_valid_reg;
  reg  [          CLIENT_W-1:0] beat_client_reg;
  reg                           beat_err_reg;

  // Error report
  reg                           err_valid_reg;
  reg  [          CLIENT_W-1:0] err_client_reg;
  reg  [        LIST_TAG_W-1:0] err_tag_reg;

  // Burst sizing
  reg  [        BEAT_CNT_W-1:0] burst_len         [   0:CLIENTS-1];
  reg  [        BEAT_CNT_W-1:0] to_boundary;
  reg  [           CLIENTS-1:0] below_limit;
  reg  [           CLIENTS-1:0] ar_want;
  reg  [           CLIENTS-1:0] job_accept;

  // Slot allocation
  reg                           any_free;
  reg  [        SLOT_IDX_W-1:0] free_slot;
  wire [           CLIENTS-1:0] ar_grant;
  wire [          CLIENT_W-1:0] ar_client;
  wire                          ar_any;
  wire                          ar_push;
  wire                          ar_push_ready;
  wire                          ar_import;
  reg  [            ADDR_W-1:0] ar_push_addr;
  reg  [        BEAT_IDX_W-1:0] ar_push_len;
  reg  [        READ_SLOTS-1:0] slot_alloc;

  // Order queues and delivery choice
  wire [           CLIENTS-1:0] order_valid;
  wire [CLIENTS*SLOT_IDX_W-1:0] order_head;
  reg  [        SLOT_IDX_W-1:0] head_slot         [   0:CLIENTS-1];
  reg  [        BEAT_IDX_W-1:0] head_rd_cnt       [   0:CLIENTS-1];
  reg  [           CLIENTS-1:0] head_last;
  reg  [           CLIENTS-1:0] head_err;
  reg  [           CLIENTS-1:0] dl_want;
  wire [           CLIENTS-1:0] dl_grant;
  wire [          CLIENT_W-1:0] dl_client;
  wire                          dl_any;
  wire                          dl_fire;
  reg  [       LAND_ADDR_W-1:0] dl_addr;
  reg                           dl_err;
  reg  [        READ_SLOTS-1:0] slot_read;
  reg  [        READ_SLOTS-1:0] slot_avail;
  reg  [        READ_SLOTS-1:0] slot_free;

  // Landing
  wire                          land_hit;
  wire                          land_write;
  wire [        BEAT_IDX_W-1:0] land_beat;
  wire                          land_last;
  wire [       LAND_ADDR_W-1:0] land_addr;
  wire                          land_import;
  wire                          land_err_new;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  // Bursts end on 1 KB boundaries, so every burst after the first of a job
  // starts at beat 0 of a block.
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      to_boundary = SLOT_BEATS[BEAT_CNT_W-1:0] - {1'b0, job_beat_reg[c]};
      if (job_left_reg[c][JOB_BEATS_W-1:BEAT_CNT_W] == 0 &&
          job_left_reg[c][BEAT_CNT_W-1:0] < to_boundary) begin
        burst_len[c] = job_left_reg[c][BEAT_CNT_W-1:0];
      end else begin
        burst_len[c] = to_boundary;
      end
      job_accept[c] = job_valid[c] && job_ready[c] && !drain;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg <= {CLIENTS{1'b0}};
      list_tag_reg   <= {LIST_TAG_W{1'b0}};
      for (c = 0; c < CLIENTS; c = c + 1) begin
        job_left_reg[c] <= {JOB_BEATS_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (drain) begin
          job_active_reg[c] <= 1'b0;
        end else if (job_accept[c]) begin
          job_active_reg[c] <= (job_beats[c*JOB_BEATS_W+:JOB_BEATS_W] != 0);
          job_left_reg[c]   <= job_beats[c*JOB_BEATS_W+:JOB_BEATS_W];
          job_hi_reg[c]     <= job_addr[c*ADDR_W+32+:BLOCK_HI_W];
          job_lo_reg[c]     <= job_addr[c*ADDR_W+BLOCK_LSB+:BLOCK_LO_W];
          job_beat_reg[c]   <= job_addr[c*ADDR_W+BEAT_BYTES_LOG2+:BEAT_IDX_W];
          if (c == CLIENT_LIST) begin
            list_tag_reg <= job_tag;
          end
        end else if (ar_grant[c]) begin
          job_active_reg[c] <= (job_left_reg[c] != {{(JOB_BEATS_W - BEAT_CNT_W) {1'b0}}, burst_len[c]});
          job_left_reg[c] <= job_left_reg[c] - {{(JOB_BEATS_W - BEAT_CNT_W) {1'b0}}, burst_len[c]};
          job_beat_reg[c] <= {BEAT_IDX_W{1'b0}};
          job_lo_reg[c] <= job_lo_reg[c] + 1'b1;
          if (&job_lo_reg[c]) begin
            job_hi_reg[c] <= job_hi_reg[c] + 1'b1;
          end
        end
      end
    end
  end

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_job_ready
      assign job_ready[g] = rst_n && (drain || !job_active_reg[g]);
    end
  endgenerate

  // ==========================================================================
  // Slot allocation and address issue
  // ==========================================================================

  // Lowest free slot
  always @(*) begin
    any_free  = 1'b0;
    free_slot = {SLOT_IDX_W{1'b0}};
    for (s = READ_SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_busy_reg[s]) begin
        any_free  = 1'b1;
        free_slot = s[SLOT_IDX_W-1:0];
      end
    end
  end

  // List reads take any free slot and import records all but two, so that
  // the index list and a descriptor fetch always find one. Builder reads
  // leave one for the descriptor fetch. Every other client holds at most four.
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (c == CLIENT_HREC) begin
        below_limit[c] = client_cnt_reg[c] < HREC_SLOTS[CLIENT_CNT_W-1:0];
      end else if (c == CLIENT_BUILD) begin
        below_limit[c] = client_cnt_reg[c] < BUILD_SLOTS[CLIENT_CNT_W-1:0];
      end else begin
        below_limit[c] = client_cnt_reg[c] < CLIENT_SLOTS[CLIENT_CNT_W-1:0];
      end
      ar_want[c] = job_active_reg[c] && any_free && ar_push_ready &&
          (c == CLIENT_LIST || below_limit[c]);
    end
  end

  vmd_rr_arb #(
      .N    (CLIENTS),
      .IDX_W(CLIENT_W)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ar_want),
      .grant      (ar_grant),
      .grant_idx  (ar_client),
      .grant_valid(ar_any),
      .accept     (ar_push)
  );

  // Drain stops a grant after the arbiter, off the request path, because it
  // arrives late in the cycle. The pointer holds, as with no request.
  assign ar_push = ar_any && !drain;

  always @(*) begin
    ar_push_addr = {ADDR_W{1'b0}};
    ar_push_len  = {BEAT_IDX_W{1'b0}};
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (ar_grant[c]) begin
        ar_push_addr = ar_push_addr |
            {job_hi_reg[c], job_lo_reg[c], job_beat_reg[c], {BEAT_BYTES_LOG2{1'b0}}};
        ar_push_len = ar_push_len | (burst_len[c][BEAT_IDX_W-1:0] - 1'b1);
      end
    end
    for (s = 0; s < READ_SLOTS; s = s + 1) begin
      slot_alloc[s] = ar_push && (free_slot == s[SLOT_IDX_W-1:0]);
    end
  end

  // Import and builder reads deliver their beats with the response.
  assign ar_import = ar_grant[CLIENT_HIDX] || ar_grant[CLIENT_HREC] || ar_grant[CLIENT_BUILD];

  // Address stage with a skid entry, so the push side sees a registered ready
  assign ar_push_ready = !ar_skid_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_out_valid_reg  <= 1'b0;
      ar_out_id_reg     <= {SLOT_IDX_W{1'b0}};
      ar_out_len_reg    <= {BEAT_IDX_W{1'b0}};
      ar_skid_valid_reg <= 1'b0;
    end else if (!ar_out_valid_reg || m_axi_arready) begin
      if (ar_skid_valid_reg) begin
        ar_out_valid_reg  <= 1'b1;
        ar_out_id_reg     <= ar_skid_id_reg;
        ar_out_addr_reg   <= ar_skid_addr_reg;
        ar_out_len_reg    <= ar_skid_len_reg;
        ar_skid_valid_reg <= 1'b0;
      end else begin
        ar_out_valid_reg <= ar_push;
        ar_out_id_reg    <= free_slot;
        ar_out_addr_reg  <= ar_push_addr;
        ar_out_len_reg   <= ar_push_len;
      end
    end else if (ar_push) begin
      ar_skid_valid_reg <= 1'b1;
      ar_skid_id_reg    <= free_slot;
      ar_skid_addr_reg  <= ar_push_addr;
      ar_skid_len_reg   <= ar_push_len;
    end
  end

  assign m_axi_arvalid = rst_n && ar_out_valid_reg;
  assign m_axi_arid    = ar_out_id_reg;
  assign m_axi_araddr  = ar_out_addr_reg;
  assign m_axi_arlen   = {{(AXI_LEN_W - BEAT_IDX_W) {1'b0}}, ar_out_len_reg};

  // ==========================================================================
  // Read data landing
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid && rready_reg;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && rready_reg) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_err_reg  <= (m_axi_rresp == AXI_RESP_SLVERR) || (m_axi_rresp == AXI_RESP_DECERR);
    end
  end

  assign m_axi_rready = rst_n && rready_reg;

  // Beats of a discarded read are counted but not written.
  assign land_hit     = r_valid_reg && slot_busy_reg[r_id_reg];
  assign land_write   = land_hit && !slot_discard_reg[r_id_reg];
  assign land_beat    = slot_wr_cnt_reg[r_id_reg][BEAT_IDX_W-1:0];
  assign land_last    = (land_beat == slot_last_reg[r_id_reg]);
  assign land_addr    = {r_id_reg, land_beat};
  assign land_import  = slot_import_reg[r_id_reg];
  assign land_err_new = land_write && r_err_reg && !slot_err_reg[r_id_reg] && !land_import;

  vmd_ram_1r1w #(
      .DEPTH (LAND_DEPTH),
      .WIDTH (BEAT_W),
      .ADDR_W(LAND_ADDR_W)
  ) u_landing (
      .clk    (clk),
      .rd_en  (dl_fire),
      .rd_addr(dl_addr),
      .rd_data(beat_data),
      .wr_en  (land_write),
      .wr_addr(land_addr),
      .wr_data(r_data_reg)
  );

  // ==========================================================================
  // Slot table
  // ==========================================================================

  always @(*) begin
    for (s = 0; s < READ_SLOTS; s = s + 1) begin
      slot_avail[s] = (slot_wr_cnt_reg[s] != {1'b0, slot_rd_cnt_reg[s]}) &&
          (!slot_err_reg[s] || slot_import_reg[s]);
      slot_free[s] = (slot_read[s] && slot_rd_cnt_reg[s] == slot_last_reg[s]) ||
          (slot_busy_reg[s] && slot_discard_reg[s] && slot_full_reg[s]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg    <= {READ_SLOTS{1'b0}};
      slot_discard_reg <= {READ_SLOTS{1'b0}};
      slot_err_reg     <= {READ_SLOTS{1'b0}};
      slot_full_reg    <= {READ_SLOTS{1'b0}};
      slot_import_reg  <= {READ_SLOTS{1'b0}};
      for (s = 0; s < READ_SLOTS; s = s + 1) begin
        slot_wr_cnt_reg[s] <= {BEAT_CNT_W{1'b0}};
        slot_rd_cnt_reg[s] <= {BEAT_IDX_W{1'b0}};
      end
    end else begin
      for (s = 0; s < READ_SLOTS; s = s + 1) begin
        if (slot_alloc[s]) begin
          slot_busy_reg[s]    <= 1'b1;
          slot_discard_reg[s] <= 1'b0;
          slot_err_reg[s]     <= 1'b0;
          slot_full_reg[s]    <= 1'b0;
          slot_import_reg[s]  <= ar_import;
          slot_tag_reg[s]     <= list_tag_reg;
          slot_client_reg[s]  <= ar_client;
          slot_last_reg[s]    <= ar_push_len;
          slot_wr_cnt_reg[s]  <= {BEAT_CNT_W{1'b0}};
          slot_rd_cnt_reg[s]  <= {BEAT_IDX_W{1'b0}};
        end else begin
          if (land_hit && r_id_reg == s[SLOT_IDX_W-1:0]) begin
            slot_wr_cnt_reg[s] <= slot_wr_cnt_reg[s] + 1'b1;
            if (land_last) begin
              slot_full_reg[s] <= 1'b1;
            end
            if (r_err_reg) begin
              slot_err_reg[s] <= 1'b1;
            end
            if (r_err_reg && !slot_err_reg[s]) begin
              slot_err_beat_reg[s] <= land_beat;
            end
          end
          if (slot_read[s]) begin
            slot_rd_cnt_reg[s] <= slot_rd_cnt_reg[s] + 1'b1;
          end
          if (drain && slot_busy_reg[s]) begin
            slot_discard_reg[s] <= 1'b1;
          end
          if (slot_free[s]) begin
            slot_busy_reg[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Slots held per limited client, counted again from zero after a drain
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        client_cnt_reg[c] <= {CLIENT_CNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (drain || c == CLIENT_LIST) begin
          client_cnt_reg[c] <= {CLIENT_CNT_W{1'b0}};
        end else if (ar_grant[c] && !(dl_grant[c] && head_last[c])) begin
          client_cnt_reg[c] <= client_cnt_reg[c] + 1'b1;
        end else if (!ar_grant[c] && dl_grant[c] && head_last[c]) begin
          client_cnt_reg[c] <= client_cnt_reg[c] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Delivery order
  // ==========================================================================

  // Each client keeps its slots in address issue order.
  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_order
      localparam ORDER_DEPTH = (g == CLIENT_LIST) ? READ_SLOTS :
          ((g == CLIENT_HREC) ? HREC_SLOTS : ((g == CLIENT_BUILD) ? BUILD_SLOTS : CLIENT_SLOTS));
      // Ready and count stay open, since the slots bound the occupancy.
      wire                   order_push_ready;
      wire [ORDER_CNT_W-1:0] order_count;
      vmd_fifo #(
          .WIDTH(SLOT_IDX_W),
          .DEPTH(ORDER_DEPTH),
          .CNT_W(ORDER_CNT_W)
      ) u_order (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (drain),
          .in_valid (ar_push && ar_grant[g]),
          .in_ready (order_push_ready),
          .in_data  (free_slot),
          .out_valid(order_valid[g]),
          .out_ready(dl_fire && dl_grant[g] && head_last[g]),
          .out_data (order_head[g*SLOT_IDX_W+:SLOT_IDX_W]),
          .count    (order_count)
      );
    end
  endgenerate

  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      head_slot[c]   = order_head[c*SLOT_IDX_W+:SLOT_IDX_W];
      head_rd_cnt[c] = slot_rd_cnt_reg[head_slot[c]];
      head_last[c]   = (head_rd_cnt[c] == slot_last_reg[head_slot[c]]);
      dl_want[c]     = order_valid[c] && slot_avail[head_slot[c]] && client_take[c];
    end
  end

  // Import and builder beats carry their read response. From the first
  // errored beat of a burst on, every beat is marked.
  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      head_err[c] = (c == CLIENT_HIDX || c == CLIENT_HREC || c == CLIENT_BUILD) &&
          slot_err_reg[head_slot[c]] &&
          (slot_err_beat_reg[head_slot[c]] <= head_rd_cnt[c]);
    end
  end

  vmd_rr_arb #(
      .N    (CLIENTS),
      .IDX_W(CLIENT_W)
  ) u_dl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (dl_want),
      .grant      (dl_grant),
      .grant_idx  (dl_client),
      .grant_valid(dl_any),
      .accept     (dl_fire)
  );

  // Drain stops delivery after the arbiter, as for the address grant
  assign dl_fire = dl_any && !drain;

  always @(*) begin
    dl_addr = {LAND_ADDR_W{1'b0}};
    dl_err  = 1'b0;
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (dl_grant[c]) begin
        dl_addr = dl_addr | {head_slot[c], head_rd_cnt[c]};
        dl_err  = dl_err | head_err[c];
      end
    end
    for (s = 0; s < READ_SLOTS; s = s + 1) begin
      slot_read[s] = dl_fire && (dl_addr[LAND_ADDR_W-1:BEAT_IDX_W] == s[SLOT_IDX_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= dl_fire;
    end
  end

  always @(posedge clk) begin
    if (dl_fire) begin
      beat_client_reg <= dl_client;
      beat_err_reg    <= dl_err;
    end
  end

  assign beat_valid  = beat_valid_reg;
  assign beat_client = beat_client_reg;
  assign beat_err    = beat_err_reg;

  // ==========================================================================
  // Error report and status
  // ==========================================================================

  // One report per read, on its first beat with SLVERR or DECERR. Import and
  // builder reads report none, since their beats carry the response.
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= land_err_new;
    end
  end

  always @(posedge clk) begin
    if (land_err_new) begin
      err_client_reg <= slot_client_reg[r_id_reg];
      err_tag_reg    <= (slot_client_reg[r_id_reg] == CLIENT_LIST) ? slot_tag_reg[r_id_reg] :
          {LIST_TAG_W{1'b0}};
    end
  end

  assign err_valid = err_valid_reg;
  assign err_client = err_client_reg;
  assign err_tag = err_tag_reg;

  assign rd_idle = !(|job_active_reg) && !(|slot_busy_reg) && !ar_out_valid_reg &&
      !ar_skid_valid_reg && !r_valid_reg && !beat_valid_reg;

endmodule
