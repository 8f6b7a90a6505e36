// ============================================================================
// vmd_top.v : pair-force subsystem top level
// ============================================================================

module vmd_top (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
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
    m_axis_grid_tvalid,
    m_axis_grid_tready,
    m_axis_grid_tdata,
    m_axis_grid_tuser,
    m_axis_grid_tlast,
    irq
);

`ifdef VMD_BUILD_LARGE
  parameter NUM_PIPES = 16;
  parameter NUM_BANKS = 32;
  parameter MAX_ATOMS = 16384;
`else
  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;
`endif

  input wire clk;
  input wire rst_n;

  // Register port
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Memory port
  output wire [3:0] m_axi_arid;
  output wire [63:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [3:0] m_axi_rid;
  input wire [511:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [511:0] m_axi_wdata;
  output wire [63:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  // Grid stream
  output wire m_axis_grid_tvalid;
  input wire m_axis_grid_tready;
  output wire [511:0] m_axis_grid_tdata;
  output wire [27:0] m_axis_grid_tuser;
  output wire m_axis_grid_tlast;

  output wire irq;

  `include "vmd_defs.vh"

  localparam PIPE_IDX_W = (NUM_PIPES > 1) ? $clog2(NUM_PIPES) : 1;

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Ring and run registers
  wire [                     ADDR_W-1:0] ring_base;
  wire [                RING_SIZE_W-1:0] ring_size;
  wire [                 RING_IDX_W-1:0] ring_tail;
  wire                                   ring_tail_write;
  wire                                   abort_req;
  wire [                 RING_IDX_W-1:0] ring_head;
  wire [                      POS_W-1:0] box_x;
  wire [                      POS_W-1:0] box_y;
  wire [                      POS_W-1:0] box_z;
  wire [                      POS_W-1:0] box_bx;
  wire [                      POS_W-1:0] box_cx;
  wire [                      POS_W-1:0] box_cy;
  wire [                       R2_W-1:0] cutoff2;
  wire [                       R2_W-1:0] floor2;
  wire [                     CMAP_W-1:0] class_map;
  wire [                           31:0] grid_size;
  wire [                           31:0] grid_ctrl;
  wire [                           31:0] home_lo;
  wire [                           31:0] home_hi;
  wire [                       R2_W-1:0] list_cutoff2;

  // Status, errors and interrupts
  wire                                   status_busy;
  wire                                   status_abort_busy;
  wire                                   status_stopped;
  wire                                   status_sweep;
  wire [                            1:0] status_runs;
  wire                                   err_set;
  wire [                    CAUSE_W-1:0] err_cause;
  wire [                     ADDR_W-1:0] err_addr;
  wire                                   err_clear;
  wire                                   irq_fence_set;
  wire                                   irq_abort_set;
  wire [                           31:0] completed;
  wire [                           31:0] runs_started;
  wire [                           22:0] loaded;
  wire [                 ATOM_CNT_W-1:0] atom_count;
  wire [               DESC_COUNT_W-1:0] list_nlists;
  wire [              DESC_NPAIRS_W-1:0] list_npairs;
  wire                                   evt_run_active;
  wire                                   evt_gap_reset;

  // DMA jobs
  wire                                   dfetch_req_valid;
  wire                                   dfetch_req_ready;
  wire [                     ADDR_W-1:0] dfetch_req_addr;
  wire [                JOB_BEATS_W-1:0] dfetch_req_beats;
  wire                                   desc_valid;
  wire                                   desc_ready;
  wire [                     BEAT_W-1:0] desc_data;
  wire                                   list_req_valid;
  wire                                   list_req_ready;
  wire [                     ADDR_W-1:0] list_req_addr;
  wire [                JOB_BEATS_W-1:0] list_req_beats;
  wire [                 LIST_TAG_W-1:0] list_req_tag;
  wire                                   aload_req_valid;
  wire                                   aload_req_ready;
  wire [                     ADDR_W-1:0] aload_req_addr;
  wire [                 ATOM_CNT_W-1:0] aload_req_count;
  wire                                   aload_done;
  wire                                   tload_req_valid;
  wire                                   tload_req_ready;
  wire [                     ADDR_W-1:0] tload_req_addr;
  wire [                     SLOT_W-1:0] tload_req_slot;
  wire                                   tload_done;
  wire                                   yload_req_valid;
  wire                                   yload_req_ready;
  wire [                     ADDR_W-1:0] yload_req_addr;
  wire [                   NTYPES_W-1:0] yload_req_ntypes;
  wire                                   yload_done;
  wire                                   store_req_valid;
  wire                                   store_req_ready;
  wire [                     ADDR_W-1:0] store_req_addr;
  wire [                JOB_BEATS_W-1:0] store_req_beats;
  wire                                   store_done;
  wire                                   hidx_req_valid;
  wire                                   hidx_req_ready;
  wire [                     ADDR_W-1:0] hidx_req_addr;
  wire [                JOB_BEATS_W-1:0] hidx_req_beats;
  wire                                   hidx_valid;
  wire                                   hidx_ready;
  wire [                     BEAT_W-1:0] hidx_data;
  wire                                   hidx_err;
  wire                                   hrec_req_valid;
  wire                                   hrec_req_ready;
  wire [                     ADDR_W-1:0] hrec_req_addr;
  wire [                JOB_BEATS_W-1:0] hrec_req_beats;
  wire                                   hrec_valid;
  wire                                   hrec_ready;
  wire [                     BEAT_W-1:0] hrec_data;
  wire                                   hrec_err;
  wire                                   brd_req_valid;
  wire                                   brd_req_ready;
  wire [                     ADDR_W-1:0] brd_req_addr;
  wire [                JOB_BEATS_W-1:0] brd_req_beats;
  wire                                   brd_valid;
  wire                                   brd_ready;
  wire [                     BEAT_W-1:0] brd_data;
  wire                                   brd_err;
  wire                                   bwr_req_valid;
  wire                                   bwr_req_ready;
  wire [                     ADDR_W-1:0] bwr_req_addr;
  wire [                JOB_BEATS_W-1:0] bwr_req_beats;
  wire                                   bwr_data_valid;
  wire                                   bwr_data_ready;
  wire [                     BEAT_W-1:0] bwr_data;
  wire [                     STRB_W-1:0] bwr_strb;
  wire                                   drain;
  wire                                   dma_idle;
  wire                                   dma_wr_idle;
  wire                                   dma_err_valid;
  wire                                   dma_err_write;
  wire [                            2:0] dma_err_client;
  wire [                 LIST_TAG_W-1:0] dma_err_tag;

  // List stream and runs
  wire                                   list_valid;
  wire                                   list_ready;
  wire [                     BEAT_W-1:0] list_data;
  wire                                   run_valid;
  wire                                   run_ready;
  wire                                   run_tag;
  wire [               DESC_COUNT_W-1:0] run_nlists;
  wire [              DESC_NPAIRS_W-1:0] run_npairs;
  wire [                            1:0] run_accept;
  wire                                   stream_idle;
  wire                                   list_err_valid;
  wire [                    CAUSE_W-1:0] list_err_cause;
  wire                                   list_err_tag;
  wire [                           63:0] tag_written;
  wire [                            1:0] tag_stream_done;
  wire [                            1:0] tag_busy;
  wire [                            1:0] tag_issue_done;
  wire                                   sched_idle;

  // Run register sets
  wire [                  RUN_SET_W-1:0] run_set0;
  wire [                  RUN_SET_W-1:0] run_set1;

  // Loads
  wire                                   atom_wr_valid;
  wire [                     ATOM_W-1:0] atom_wr_index;
  wire [              RECS_PER_BEAT-1:0] atom_wr_mask;
  wire [                     BEAT_W-1:0] atom_wr_data;
  wire                                   table_wr_valid;
  wire [                     SLOT_W-1:0] table_wr_slot;
  wire [                  SEG_IDX_W-1:0] table_wr_seg;
  wire [                      SEG_W-1:0] table_wr_data;
  wire                                   type_wr_valid;
  wire [                 TYPE_IDX_W-1:0] type_wr_index;
  wire [               TYPE_ENTRY_W-1:0] type_wr_data;

  // j FIFOs to the scheduler
  wire [      NUM_PIPES*JFIFO_CNT_W-1:0] fifo_count;
  wire [     NUM_PIPES*WINDOW*ENT_W-1:0] fifo_head;
  wire [            NUM_PIPES*POP_W-1:0] fifo_pop;

  // Gather and issue
  wire [                  NUM_BANKS-1:0] gather_valid;
  wire [            NUM_BANKS*ROW_W-1:0] gather_row;
  wire [       NUM_BANKS*PIPE_IDX_W-1:0] gather_pipe;
  wire [                  NUM_PIPES-1:0] issue_valid;
  wire [           NUM_PIPES*META_W-1:0] issue_meta;
  wire [            NUM_PIPES*REC_W-1:0] pipe_rec;

  // Scatter
  wire [                  NUM_PIPES-1:0] j_valid;
  wire [            NUM_PIPES*CON_W-1:0] j_con;
  wire [                  NUM_PIPES-1:0] itot_valid;
  wire [                  NUM_PIPES-1:0] itot_ready;
  wire [            NUM_PIPES*CON_W-1:0] itot_con;
  wire [                  NUM_PIPES-1:0] itot_pop;
  wire [                  NUM_BANKS-1:0] credit_return;
  wire                                   sweep_start;
  wire                                   sweep_busy;
  wire                                   store_start;
  wire [                     ATOM_W-1:0] store_first;
  wire [                 ATOM_CNT_W-1:0] store_count;
  wire                                   store_trailer;
  wire                                   store_clear;
  wire                                   store_busy;
  wire                                   scatter_idle;
  wire                                   scatter_sdata_valid;
  wire                                   scatter_sdata_ready;
  wire [                     BEAT_W-1:0] scatter_sdata_data;
  wire [                     STRB_W-1:0] scatter_sdata_strb;
  wire                                   sdata_valid;
  wire                                   sdata_ready;
  wire [                     BEAT_W-1:0] sdata_data;
  wire [                     STRB_W-1:0] sdata_strb;

  // Halo import
  wire                                   imp_start;
  wire [             IMPORT_COUNT_W-1:0] imp_count;
  wire [                     ADDR_W-1:0] imp_rec_addr;
  wire [                     ADDR_W-1:0] imp_idx_addr;
  wire                                   imp_done;
  wire                                   imp_err_valid;
  wire [                    CAUSE_W-1:0] imp_err_cause;
  wire                                   imp_idle;
  wire                                   imp_valid;
  wire                                   imp_ready;
  wire [                      CON_W-1:0] imp_con;

  // List builder
  wire                                   lb_start;
  wire [                     ADDR_W-1:0] lb_list_addr;
  wire [               DESC_COUNT_W-1:0] lb_capacity;
  wire [                     ADDR_W-1:0] lb_cell_addr;
  wire [                     ADDR_W-1:0] lb_excl_addr;
  wire                                   lb_excl;
  wire                                   lb_drain;
  wire                                   lb_done;
  wire                                   lb_err_valid;
  wire [                    CAUSE_W-1:0] lb_err_cause;
  wire [               DESC_COUNT_W-1:0] lb_nlists;
  wire [              DESC_NPAIRS_W-1:0] lb_npairs;
  wire                                   lb_idle;
  wire [                  NUM_BANKS-1:0] bld_rd_valid;
  wire [            NUM_BANKS*ROW_W-1:0] bld_rd_row;
  wire [          NUM_BANKS*3*POS_W-1:0] bank_pos;

  // Charge spreading
  wire [                           31:0] spread_grid;
  wire                                   spr_job_valid;
  wire                                   spr_job_ready;
  wire [                     ATOM_W-1:0] spr_job_first;
  wire [                 ATOM_CNT_W-1:0] spr_job_count;
  wire [              SPREAD_GRID_W-1:0] spr_job_grid;
  wire                                   spr_abort;
  wire                                   spr_done;
  wire                                   spr_idle;
  wire [                  NUM_BANKS-1:0] spr_rd_valid;
  wire [            NUM_BANKS*ROW_W-1:0] spr_rd_row;
  wire [            NUM_BANKS*REC_W-1:0] bank_rec;
  wire                                   evt_spread_stall;

  // Reduction
  wire [         NUM_PIPES*ENERGY_W-1:0] part_energy;
  wire [NUM_PIPES*VIRIAL_N*ENERGY_W-1:0] part_virial;
  wire                                   part_clear;
  wire                                   reduce_collect;
  wire                                   reduce_clear;
  wire                                   reduce_busy;
  wire [                  TRAILER_W-1:0] trailer;
  wire [                   ENERGY_W-1:0] energy_total;

  // Group sums
  wire [         NUM_PIPES*ENERGY_W-1:0] part_group;
  wire [                GROUP_SUM_W-1:0] group_sel;
  wire [                  NUM_PIPES-1:0] group_rd_clear;
  wire                                   group_clear;
  wire                                   groups_start;
  wire                                   groups_clear;
  wire                                   groups_abort;
  wire                                   groups_busy;
  wire                                   gdata_valid;
  wire                                   gdata_ready;
  wire [                     BEAT_W-1:0] gdata_data;

  // Events and flags
  wire [                  NUM_PIPES-1:0] evt_issue;
  wire [                  NUM_PIPES-1:0] evt_stall_bank;
  wire [                  NUM_PIPES-1:0] evt_stall_empty;
  wire [                  NUM_PIPES-1:0] evt_stall_credit;
  wire [                  NUM_PIPES-1:0] pipe_flag_clamp;
  wire [                  NUM_PIPES-1:0] pipe_flag_sat;

  assign itot_pop = itot_valid & itot_ready;

  // ==========================================================================
  // Control and registers
  // ==========================================================================
  vmd_regs #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_tail        (ring_tail),
      .ring_tail_write  (ring_tail_write),
      .abort_req        (abort_req),
      .ring_head        (ring_head),
      .box_x            (box_x),
      .box_y            (box_y),
      .box_z            (box_z),
      .box_bx           (box_bx),
      .box_cx           (box_cx),
      .box_cy           (box_cy),
      .cutoff2          (cutoff2),
      .floor2           (floor2),
      .class_map        (class_map),
      .grid_size        (grid_size),
      .grid_ctrl        (grid_ctrl),
      .home_lo          (home_lo),
      .home_hi          (home_hi),
      .list_cutoff2     (list_cutoff2),
      .spread_grid      (spread_grid),
      .status_busy      (status_busy),
      .status_abort_busy(status_abort_busy),
      .status_stopped   (status_stopped),
      .status_sweep     (status_sweep),
      .status_runs      (status_runs),
      .err_set          (err_set),
      .err_cause        (err_cause),
      .err_addr         (err_addr),
      .err_clear        (err_clear),
      .irq_fence_set    (irq_fence_set),
      .irq_abort_set    (irq_abort_set),
      .completed        (completed),
      .runs_started     (runs_started),
      .loaded           (loaded),
      .atom_count       (atom_count),
      .list_nlists      (list_nlists),
      .list_npairs      (list_npairs),
      .flag_clamp_set   (|pipe_flag_clamp),
      .flag_sat_set     (|pipe_flag_sat),
      .evt_issue        (evt_issue),
      .evt_stall_bank   (evt_stall_bank),
      .evt_stall_empty  (evt_stall_empty),
      .evt_stall_credit (evt_stall_credit),
      .evt_run_active   (evt_run_active),
      .evt_gap_reset    (evt_gap_reset),
      .evt_spread_stall (evt_spread_stall),
      .energy_total     (energy_total)
  );

  // ==========================================================================
  // Descriptor engine
  // ==========================================================================
  vmd_desc_engine #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_desc_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_tail        (ring_tail),
      .ring_tail_write  (ring_tail_write),
      .abort_req        (abort_req),
      .ring_head        (ring_head),
      .box_x            (box_x),
      .box_y            (box_y),
      .box_z            (box_z),
      .box_bx           (box_bx),
      .box_cx           (box_cx),
      .box_cy           (box_cy),
      .cutoff2          (cutoff2),
      .floor2           (floor2),
      .class_map        (class_map),
      .grid_size        (grid_size),
      .grid_ctrl        (grid_ctrl),
      .home_lo          (home_lo),
      .home_hi          (home_hi),
      .status_busy      (status_busy),
      .status_abort_busy(status_abort_busy),
      .status_stopped   (status_stopped),
      .status_sweep     (status_sweep),
      .status_runs      (status_runs),
      .err_set          (err_set),
      .err_cause        (err_cause),
      .err_addr         (err_addr),
      .err_clear        (err_clear),
      .irq_fence_set    (irq_fence_set),
      .irq_abort_set    (irq_abort_set),
      .completed        (completed),
      .runs_started     (runs_started),
      .loaded           (loaded),
      .atom_count       (atom_count),
      .list_nlists      (list_nlists),
      .list_npairs      (list_npairs),
      .evt_run_active   (evt_run_active),
      .evt_gap_reset    (evt_gap_reset),
      .dfetch_req_valid (dfetch_req_valid),
      .dfetch_req_ready (dfetch_req_ready),
      .dfetch_req_addr  (dfetch_req_addr),
      .dfetch_req_beats (dfetch_req_beats),
      .desc_valid       (desc_valid),
      .desc_ready       (desc_ready),
      .desc_data        (desc_data),
      .list_req_valid   (list_req_valid),
      .list_req_ready   (list_req_ready),
      .list_req_addr    (list_req_addr),
      .list_req_beats   (list_req_beats),
      .list_req_tag     (list_req_tag),
      .aload_req_valid  (aload_req_valid),
      .aload_req_ready  (aload_req_ready),
      .aload_req_addr   (aload_req_addr),
      .aload_req_count  (aload_req_count),
      .aload_done       (aload_done),
      .tload_req_valid  (tload_req_valid),
      .tload_req_ready  (tload_req_ready),
      .tload_req_addr   (tload_req_addr),
      .tload_req_slot   (tload_req_slot),
      .tload_done       (tload_done),
      .yload_req_valid  (yload_req_valid),
      .yload_req_ready  (yload_req_ready),
      .yload_req_addr   (yload_req_addr),
      .yload_req_ntypes (yload_req_ntypes),
      .yload_done       (yload_done),
      .store_req_valid  (store_req_valid),
      .store_req_ready  (store_req_ready),
      .store_req_addr   (store_req_addr),
      .store_req_beats  (store_req_beats),
      .store_done       (store_done),
      .drain            (drain),
      .dma_idle         (dma_idle),
      .dma_wr_idle      (dma_wr_idle),
      .dma_err_valid    (dma_err_valid),
      .dma_err_write    (dma_err_write),
      .dma_err_client   (dma_err_client),
      .dma_err_tag      (dma_err_tag),
      .run_valid        (run_valid),
      .run_ready        (run_ready),
      .run_tag          (run_tag),
      .run_nlists       (run_nlists),
      .run_npairs       (run_npairs),
      .stream_idle      (stream_idle),
      .list_err_valid   (list_err_valid),
      .list_err_cause   (list_err_cause),
      .list_err_tag     (list_err_tag),
      .sched_idle       (sched_idle),
      .tag_busy         (tag_busy),
      .tag_issue_done   (tag_issue_done),
      .run_set0         (run_set0),
      .run_set1         (run_set1),
      .imp_start        (imp_start),
      .imp_count        (imp_count),
      .imp_rec_addr     (imp_rec_addr),
      .imp_idx_addr     (imp_idx_addr),
      .imp_done         (imp_done),
      .imp_err_valid    (imp_err_valid),
      .imp_err_cause    (imp_err_cause),
      .imp_idle         (imp_idle),
      .store_first      (store_first),
      .store_trailer    (store_trailer),
      .lb_start         (lb_start),
      .lb_list_addr     (lb_list_addr),
      .lb_capacity      (lb_capacity),
      .lb_cell_addr     (lb_cell_addr),
      .lb_excl_addr     (lb_excl_addr),
      .lb_excl          (lb_excl),
      .lb_drain         (lb_drain),
      .lb_done          (lb_done),
      .lb_err_valid     (lb_err_valid),
      .lb_err_cause     (lb_err_cause),
      .lb_nlists        (lb_nlists),
      .lb_npairs        (lb_npairs),
      .lb_idle          (lb_idle),
      .sweep_start      (sweep_start),
      .sweep_busy       (sweep_busy),
      .store_start      (store_start),
      .store_count      (store_count),
      .store_clear      (store_clear),
      .store_busy       (store_busy),
      .scatter_idle     (scatter_idle),
      .reduce_collect   (reduce_collect),
      .reduce_clear     (reduce_clear),
      .reduce_busy      (reduce_busy),
      .spread_grid      (spread_grid),
      .spr_job_valid    (spr_job_valid),
      .spr_job_ready    (spr_job_ready),
      .spr_job_first    (spr_job_first),
      .spr_job_count    (spr_job_count),
      .spr_job_grid     (spr_job_grid),
      .spr_abort        (spr_abort),
      .spr_done         (spr_done),
      .spr_idle         (spr_idle),
      .groups_start     (groups_start),
      .groups_clear     (groups_clear),
      .groups_abort     (groups_abort),
      .groups_busy      (groups_busy)
  );

  // ==========================================================================
  // Memory DMA
  // ==========================================================================
  vmd_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .dfetch_req_valid(dfetch_req_valid),
      .dfetch_req_ready(dfetch_req_ready),
      .dfetch_req_addr (dfetch_req_addr),
      .dfetch_req_beats(dfetch_req_beats),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_data       (desc_data),
      .list_req_valid  (list_req_valid),
      .list_req_ready  (list_req_ready),
      .list_req_addr   (list_req_addr),
      .list_req_beats  (list_req_beats),
      .list_req_tag    (list_req_tag),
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
      .store_req_valid (store_req_valid),
      .store_req_ready (store_req_ready),
      .store_req_addr  (store_req_addr),
      .store_req_beats (store_req_beats),
      .store_done      (store_done),
      .sdata_valid     (sdata_valid),
      .sdata_ready     (sdata_ready),
      .sdata_data      (sdata_data),
      .sdata_strb      (sdata_strb),
      .hidx_req_valid  (hidx_req_valid),
      .hidx_req_ready  (hidx_req_ready),
      .hidx_req_addr   (hidx_req_addr),
      .hidx_req_beats  (hidx_req_beats),
      .hidx_valid      (hidx_valid),
      .hidx_ready      (hidx_ready),
      .hidx_data       (hidx_data),
      .hidx_err        (hidx_err),
      .hrec_req_valid  (hrec_req_valid),
      .hrec_req_ready  (hrec_req_ready),
      .hrec_req_addr   (hrec_req_addr),
      .hrec_req_beats  (hrec_req_beats),
      .hrec_valid      (hrec_valid),
      .hrec_ready      (hrec_ready),
      .hrec_data       (hrec_data),
      .hrec_err        (hrec_err),
      .brd_req_valid   (brd_req_valid),
      .brd_req_ready   (brd_req_ready),
      .brd_req_addr    (brd_req_addr),
      .brd_req_beats   (brd_req_beats),
      .brd_valid       (brd_valid),
      .brd_ready       (brd_ready),
      .brd_data        (brd_data),
      .brd_err         (brd_err),
      .bwr_req_valid   (bwr_req_valid),
      .bwr_req_ready   (bwr_req_ready),
      .bwr_req_addr    (bwr_req_addr),
      .bwr_req_beats   (bwr_req_beats),
      .bwr_data_valid  (bwr_data_valid),
      .bwr_data_ready  (bwr_data_ready),
      .bwr_data        (bwr_data),
      .bwr_strb        (bwr_strb),
      .drain           (drain),
      .dma_idle        (dma_idle),
      .dma_wr_idle     (dma_wr_idle),
      .dma_err_valid   (dma_err_valid),
      .dma_err_write   (dma_err_write),
      .dma_err_client  (dma_err_client),
      .dma_err_tag     (dma_err_tag)
  );

  // ==========================================================================
  // List streamer
  // ==========================================================================
  vmd_list_streamer #(
      .NUM_PIPES(NUM_PIPES)
  ) u_list_streamer (
      .clk            (clk),
      .rst_n          (rst_n),
      .list_valid     (list_valid),
      .list_ready     (list_ready),
      .list_data      (list_data),
      .run_valid      (run_valid),
      .run_ready      (run_ready),
      .run_tag        (run_tag),
      .run_nlists     (run_nlists),
      .run_npairs     (run_npairs),
      .run_accept     (run_accept),
      .atom_count     (atom_count),
      .drain          (drain),
      .stream_idle    (stream_idle),
      .list_err_valid (list_err_valid),
      .list_err_cause (list_err_cause),
      .list_err_tag   (list_err_tag),
      .fifo_count     (fifo_count),
      .fifo_head      (fifo_head),
      .fifo_pop       (fifo_pop),
      .tag_written    (tag_written),
      .tag_stream_done(tag_stream_done)
  );

  // ==========================================================================
  // Gather scheduler
  // ==========================================================================
  vmd_gather_sched #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_gather_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_count      (fifo_count),
      .fifo_head       (fifo_head),
      .fifo_pop        (fifo_pop),
      .run_accept      (run_accept),
      .tag_written     (tag_written),
      .tag_stream_done (tag_stream_done),
      .gather_valid    (gather_valid),
      .gather_row      (gather_row),
      .gather_pipe     (gather_pipe),
      .issue_valid     (issue_valid),
      .issue_meta      (issue_meta),
      .credit_return   (credit_return),
      .itot_pop        (itot_pop),
      .drain           (drain),
      .sched_idle      (sched_idle),
      .tag_busy        (tag_busy),
      .tag_issue_done  (tag_issue_done),
      .evt_issue       (evt_issue),
      .evt_stall_bank  (evt_stall_bank),
      .evt_stall_empty (evt_stall_empty),
      .evt_stall_credit(evt_stall_credit)
  );

  // ==========================================================================
  // Atom store
  // ==========================================================================
  vmd_atom_store #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_atom_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .atom_wr_valid(atom_wr_valid),
      .atom_wr_index(atom_wr_index),
      .atom_wr_mask (atom_wr_mask),
      .atom_wr_data (atom_wr_data),
      .gather_valid (gather_valid),
      .gather_row   (gather_row),
      .gather_pipe  (gather_pipe),
      .pipe_rec     (pipe_rec),
      .bld_rd_valid (bld_rd_valid),
      .bld_rd_row   (bld_rd_row),
      .bank_pos     (bank_pos),
      .spr_rd_valid (spr_rd_valid),
      .spr_rd_row   (spr_rd_row),
      .bank_rec     (bank_rec)
  );

  // ==========================================================================
  // Force pipelines
  // ==========================================================================
  genvar p;
  generate
    for (p = 0; p < NUM_PIPES; p = p + 1) begin : g_pipe
      vmd_force_pipe u_force_pipe (
          .clk           (clk),
          .rst_n         (rst_n),
          .issue_valid   (issue_valid[p]),
          .issue_meta    (issue_meta[p*META_W+:META_W]),
          .atom_rec      (pipe_rec[p*REC_W+:REC_W]),
          .run_set0      (run_set0),
          .run_set1      (run_set1),
          .table_wr_valid(table_wr_valid),
          .table_wr_slot (table_wr_slot),
          .table_wr_seg  (table_wr_seg),
          .table_wr_data (table_wr_data),
          .type_wr_valid (type_wr_valid),
          .type_wr_index (type_wr_index),
          .type_wr_data  (type_wr_data),
          .j_valid       (j_valid[p]),
          .j_con         (j_con[p*CON_W+:CON_W]),
          .itot_valid    (itot_valid[p]),
          .itot_ready    (itot_ready[p]),
          .itot_con      (itot_con[p*CON_W+:CON_W]),
          .part_energy   (part_energy[p*ENERGY_W+:ENERGY_W]),
          .part_virial   (part_virial[p*VIRIAL_N*ENERGY_W+:VIRIAL_N*ENERGY_W]),
          .part_clear    (part_clear),
          .flag_clamp    (pipe_flag_clamp[p]),
          .flag_sat      (pipe_flag_sat[p]),
          .group_sel     (group_sel),
          .group_rd_clear(group_rd_clear[p]),
          .group_clear   (group_clear),
          .group_value   (part_group[p*ENERGY_W+:ENERGY_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Halo import
  // ==========================================================================
  vmd_halo_import u_halo_import (
      .clk          (clk),
      .rst_n        (rst_n),
      .drain        (drain),
      .start        (imp_start),
      .count        (imp_count),
      .rec_addr     (imp_rec_addr),
      .idx_addr     (imp_idx_addr),
      .atom_count   (atom_count),
      .idx_req_valid(hidx_req_valid),
      .idx_req_ready(hidx_req_ready),
      .idx_req_addr (hidx_req_addr),
      .idx_req_beats(hidx_req_beats),
      .idx_valid    (hidx_valid),
      .idx_ready    (hidx_ready),
      .idx_data     (hidx_data),
      .idx_err      (hidx_err),
      .rec_req_valid(hrec_req_valid),
      .rec_req_ready(hrec_req_ready),
      .rec_req_addr (hrec_req_addr),
      .rec_req_beats(hrec_req_beats),
      .rec_valid    (hrec_valid),
      .rec_ready    (hrec_ready),
      .rec_data     (hrec_data),
      .rec_err      (hrec_err),
      .add_valid    (imp_valid),
      .add_ready    (imp_ready),
      .add_con      (imp_con),
      .done         (imp_done),
      .err_valid    (imp_err_valid),
      .err_cause    (imp_err_cause),
      .idle         (imp_idle)
  );

  // ==========================================================================
  // List builder
  // ==========================================================================
  vmd_list_builder #(
      .NUM_BANKS(NUM_BANKS),
      .MAX_ATOMS(MAX_ATOMS)
  ) u_list_builder (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (lb_start),
      .start_list_addr(lb_list_addr),
      .start_capacity (lb_capacity),
      .start_cell_addr(lb_cell_addr),
      .start_excl_addr(lb_excl_addr),
      .start_excl     (lb_excl),
      .grid_size      (grid_size),
      .grid_ctrl      (grid_ctrl),
      .home_lo        (home_lo),
      .home_hi        (home_hi),
      .list_cutoff2   (list_cutoff2),
      .box_x          (box_x),
      .box_y          (box_y),
      .box_z          (box_z),
      .box_bx         (box_bx),
      .box_cx         (box_cx),
      .box_cy         (box_cy),
      .atom_count     (atom_count),
      .drain          (lb_drain),
      .done           (lb_done),
      .err_valid      (lb_err_valid),
      .err_cause      (lb_err_cause),
      .nlists         (lb_nlists),
      .npairs         (lb_npairs),
      .idle           (lb_idle),
      .brd_req_valid  (brd_req_valid),
      .brd_req_ready  (brd_req_ready),
      .brd_req_addr   (brd_req_addr),
      .brd_req_beats  (brd_req_beats),
      .brd_valid      (brd_valid),
      .brd_ready      (brd_ready),
      .brd_data       (brd_data),
      .brd_err        (brd_err),
      .bwr_req_valid  (bwr_req_valid),
      .bwr_req_ready  (bwr_req_ready),
      .bwr_req_addr   (bwr_req_addr),
      .bwr_req_beats  (bwr_req_beats),
      .bwr_data_valid (bwr_data_valid),
      .bwr_data_ready (bwr_data_ready),
      .bwr_data       (bwr_data),
      .bwr_strb       (bwr_strb),
      .wr_idle        (dma_wr_idle),
      .bld_rd_valid   (bld_rd_valid),
      .bld_rd_row     (bld_rd_row),
      .bank_pos       (bank_pos)
  );

  // ==========================================================================
  // Charge spreading
  // ==========================================================================
  vmd_spread #(
      .NUM_BANKS(NUM_BANKS)
  ) u_spread (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (spr_job_valid),
      .job_ready         (spr_job_ready),
      .job_first         (spr_job_first),
      .job_count         (spr_job_count),
      .job_grid          (spr_job_grid),
      .abort             (spr_abort),
      .done              (spr_done),
      .idle              (spr_idle),
      .gather_valid      (gather_valid),
      .rd_valid          (spr_rd_valid),
      .rd_row            (spr_rd_row),
      .bank_rec          (bank_rec),
      .m_axis_grid_tvalid(m_axis_grid_tvalid),
      .m_axis_grid_tready(m_axis_grid_tready),
      .m_axis_grid_tdata (m_axis_grid_tdata),
      .m_axis_grid_tuser (m_axis_grid_tuser),
      .m_axis_grid_tlast (m_axis_grid_tlast),
      .evt_stall         (evt_spread_stall)
  );

  // ==========================================================================
  // Scatter and accumulation
  // ==========================================================================
  vmd_scatter #(
      .NUM_PIPES(NUM_PIPES),
      .NUM_BANKS(NUM_BANKS)
  ) u_scatter (
      .clk          (clk),
      .rst_n        (rst_n),
      .j_valid      (j_valid),
      .j_con        (j_con),
      .itot_valid   (itot_valid),
      .itot_ready   (itot_ready),
      .itot_con     (itot_con),
      .credit_return(credit_return),
      .imp_valid    (imp_valid),
      .imp_ready    (imp_ready),
      .imp_con      (imp_con),
      .sweep_start  (sweep_start),
      .sweep_busy   (sweep_busy),
      .store_start  (store_start),
      .store_first  (store_first),
      .store_count  (store_count),
      .store_trailer(store_trailer),
      .store_clear  (store_clear),
      .store_busy   (store_busy),
      .trailer      (trailer),
      .sdata_valid  (scatter_sdata_valid),
      .sdata_ready  (scatter_sdata_ready),
      .sdata_data   (scatter_sdata_data),
      .sdata_strb   (scatter_sdata_strb),
      .scatter_idle (scatter_idle)
  );

  // ==========================================================================
  // Energy and virial reduction
  // ==========================================================================
  vmd_reduce #(
      .NUM_PIPES(NUM_PIPES)
  ) u_reduce (
      .clk           (clk),
      .rst_n         (rst_n),
      .part_energy   (part_energy),
      .part_virial   (part_virial),
      .part_clear    (part_clear),
      .reduce_collect(reduce_collect),
      .reduce_clear  (reduce_clear),
      .reduce_busy   (reduce_busy),
      .trailer       (trailer),
      .energy_total  (energy_total),
      .part_group    (part_group),
      .group_sel     (group_sel),
      .group_rd_clear(group_rd_clear),
      .group_clear   (group_clear),
      .groups_start  (groups_start),
      .groups_clear  (groups_clear),
      .groups_abort  (groups_abort),
      .groups_busy   (groups_busy),
      .gdata_valid   (gdata_valid),
      .gdata_ready   (gdata_ready),
      .gdata_data    (gdata_data)
  );

  // The store data port carries either the scatter read-out or the group
  // beats. The engine never runs both at once, and the group beats win.
  assign sdata_valid         = scatter_sdata_valid || gdata_valid;
  assign sdata_data          = gdata_valid ? gdata_data : scatter_sdata_data;
  assign sdata_strb          = gdata_valid ? {STRB_W{1'b1}} : scatter_sdata_strb;
  assign scatter_sdata_ready = sdata_ready && !gdata_valid;
  assign gdata_ready         = sdata_ready;

endmodule
