// ============================================================================
// vmd_regs.v : register file, counters and interrupt
// ============================================================================

module vmd_regs (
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
    irq,
    ring_base,
    ring_size,
    ring_tail,
    ring_tail_write,
    abort_req,
    ring_head,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    cutoff2,
    floor2,
    class_map,
    grid_size,
    grid_ctrl,
    home_lo,
    home_hi,
    list_cutoff2,
    spread_grid,
    status_busy,
    status_abort_busy,
    status_stopped,
    status_sweep,
    status_runs,
    err_set,
    err_cause,
    err_addr,
    err_clear,
    irq_fence_set,
    irq_abort_set,
    completed,
    runs_started,
    loaded,
    atom_count,
    list_nlists,
    list_npairs,
    flag_clamp_set,
    flag_sat_set,
    evt_issue,
    evt_stall_bank,
    evt_stall_empty,
    evt_stall_credit,
    evt_run_active,
    evt_gap_reset,
    evt_spread_stall,
    energy_total
);

  parameter NUM_PIPES = 4;
  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  localparam CNT_W = 32;
  localparam EVT_W = $clog2(NUM_PIPES + 1);
  localparam WORD_IDX_W = AXIL_ADDR_W - 2;
  localparam LOADED_W = 23;
  localparam RING_SIZE_MAX = 65536;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [31:0] BUILD_VALUE = ((MAX_ATOMS >> 8) << 16) | (NUM_BANKS << 8) | NUM_PIPES;

  // Writable bits of the grid registers
  localparam [31:0] GRID_SIZE_MASK = 32'h007F7F7F;
  localparam [31:0] GRID_CTRL_MASK = 32'h00000703;
  localparam [31:0] HOME_MASK = 32'h003F3F3F;
  localparam [31:0] SPREAD_GRID_MASK = 32'h3FFFFFFF;

  input wire clk;
  input wire rst_n;

  // Protection is ignored and registers are addressed by word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  output wire [ADDR_W-1:0] ring_base;
  output wire [RING_SIZE_W-1:0] ring_size;
  output wire [RING_IDX_W-1:0] ring_tail;
  output wire ring_tail_write;
  output wire abort_req;
  input wire [RING_IDX_W-1:0] ring_head;
  output wire [POS_W-1:0] box_x;
  output wire [POS_W-1:0] box_y;
  output wire [POS_W-1:0] box_z;
  output wire [POS_W-1:0] box_bx;
  output wire [POS_W-1:0] box_cx;
  output wire [POS_W-1:0] box_cy;
  output wire [R2_W-1:0] cutoff2;
  output wire [R2_W-1:0] floor2;
  output wire [CMAP_W-1:0] class_map;
  output wire [31:0] grid_size;
  output wire [31:0] grid_ctrl;
  output wire [31:0] home_lo;
  output wire [31:0] home_hi;
  output wire [R2_W-1:0] list_cutoff2;
  output wire [31:0] spread_grid;

  input wire status_busy;
  input wire status_abort_busy;
  input wire status_stopped;
  input wire status_sweep;
  input wire [1:0] status_runs;
  input wire err_set;
  input wire [CAUSE_W-1:0] err_cause;
  input wire [ADDR_W-1:0] err_addr;
  input wire err_clear;
  input wire irq_fence_set;
  input wire irq_abort_set;
  input wire [31:0] completed;
  input wire [31:0] runs_started;
  input wire [LOADED_W-1:0] loaded;
  input wire [ATOM_CNT_W-1:0] atom_count;
  input wire [31:0] list_nlists;
  input wire [31:0] list_npairs;
  input wire flag_clamp_set;
  input wire flag_sat_set;
  input wire [NUM_PIPES-1:0] evt_issue;
  input wire [NUM_PIPES-1:0] evt_stall_bank;
  input wire [NUM_PIPES-1:0] evt_stall_empty;
  input wire [NUM_PIPES-1:0] evt_stall_credit;
  input wire evt_run_active;
  input wire evt_gap_reset;
  input wire evt_spread_stall;
  input wire [ENERGY_W-1:0] energy_total;

  // ==========================================================================
  // Write channel
  // ==========================================================================

  reg                    aw_full_reg;
  reg  [ WORD_IDX_W-1:0] aw_word_reg;
  reg                    awready_reg;
  reg                    w_full_reg;
  reg  [AXIL_DATA_W-1:0] w_data_reg;
  reg  [            3:0] w_strb_reg;
  reg                    wready_reg;
  reg                    bvalid_reg;
  reg  [            1:0] bresp_reg;

  wire                   aw_take = s_axil_awvalid && awready_reg;
  wire                   w_take = s_axil_wvalid && wready_reg;
  wire                   write_fire = aw_full_reg && w_full_reg && !bvalid_reg;
  wire                   aw_full_next = aw_take || (aw_full_reg && !write_fire);
  wire                   w_full_next = w_take || (w_full_reg && !write_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      awready_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      wready_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      aw_full_reg <= aw_full_next;
      awready_reg <= !aw_full_next;
      w_full_reg  <= w_full_next;
      wready_reg  <= !w_full_next;
      if (write_fire) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_word_reg <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Byte mask and register selects of the write
  wire [AXIL_DATA_W-1:0] w_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire [AXIL_DATA_W-1:0] w_keep = ~w_mask;
  wire [AXIL_DATA_W-1:0] w_new = w_data_reg & w_mask;

  // Pulse and clear bits all sit in byte 0
  wire [IRQ_W-1:0] w_bits = w_data_reg[IRQ_W-1:0] & {IRQ_W{w_strb_reg[0]}};

  function is_mapped;
    input [WORD_IDX_W-1:0] word;
    reg [AXIL_ADDR_W-1:0] offset;
    begin
      offset = {word, 2'b00};
      case (offset)
        REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_RING_BASE_LO, REG_RING_BASE_HI,
        REG_RING_SIZE, REG_RING_HEAD, REG_RING_TAIL, REG_COMPLETED, REG_IRQ_STATUS,
        REG_IRQ_ENABLE, REG_ERR_CAUSE, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_RUNS_STARTED,
        REG_BOX_X, REG_BOX_Y, REG_BOX_Z, REG_CUTOFF2, REG_FLOOR2, REG_CLASS_MAP, REG_FLAGS,
        REG_LOADED, REG_ATOM_COUNT, REG_CNT_CTRL, REG_CNT_BUSY, REG_CNT_RUN, REG_CNT_ISSUE,
        REG_CNT_STALL_BANK, REG_CNT_STALL_EMPTY, REG_CNT_STALL_CREDIT, REG_CNT_GAP_MAX,
        REG_ENERGY_LO, REG_ENERGY_HI, REG_BOX_BX, REG_BOX_CX, REG_BOX_CY, REG_GRID_SIZE,
        REG_GRID_CTRL, REG_HOME_LO, REG_HOME_HI, REG_LIST_CUTOFF2, REG_LIST_NLISTS,
        REG_LIST_NPAIRS, REG_SPREAD_GRID, REG_SPREAD_STALL:
        is_mapped = 1'b1;
        default: is_mapped = 1'b0;
      endcase
    end
  endfunction

  wire [AXIL_ADDR_W-1:0] w_offset = {aw_word_reg, 2'b00};
  wire w_ctrl = write_fire && (w_offset == REG_CTRL);
  wire w_base_lo = write_fire && (w_offset == REG_RING_BASE_LO);
  wire w_base_hi = write_fire && (w_offset == REG_RING_BASE_HI);
  wire w_size = write_fire && (w_offset == REG_RING_SIZE);
  wire w_tail = write_fire && (w_offset == REG_RING_TAIL);
  wire w_irq_status = write_fire && (w_offset == REG_IRQ_STATUS);
  wire w_irq_enable = write_fire && (w_offset == REG_IRQ_ENABLE);
  wire w_box_x = write_fire && (w_offset == REG_BOX_X);
  wire w_box_y = write_fire && (w_offset == REG_BOX_Y);
  wire w_box_z = write_fire && (w_offset == REG_BOX_Z);
  wire w_box_bx = write_fire && (w_offset == REG_BOX_BX);
  wire w_box_cx = write_fire && (w_offset == REG_BOX_CX);
  wire w_box_cy = write_fire && (w_offset == REG_BOX_CY);
  wire w_cutoff2 = write_fire && (w_offset == REG_CUTOFF2);
  wire w_floor2 = write_fire && (w_offset == REG_FLOOR2);
  wire w_class_map = write_fire && (w_offset == REG_CLASS_MAP);
  wire w_flags = write_fire && (w_offset == REG_FLAGS);
  wire w_cnt_ctrl = write_fire && (w_offset == REG_CNT_CTRL);
  wire w_grid_size = write_fire && (w_offset == REG_GRID_SIZE);
  wire w_grid_ctrl = write_fire && (w_offset == REG_GRID_CTRL);
  wire w_home_lo = write_fire && (w_offset == REG_HOME_LO);
  wire w_home_hi = write_fire && (w_offset == REG_HOME_HI);
  wire w_list_cutoff2 = write_fire && (w_offset == REG_LIST_CUTOFF2);
  wire w_spread_grid = write_fire && (w_offset == REG_SPREAD_GRID);

  always @(posedge clk) begin
    if (!rst_n) begin
      bresp_reg <= AXI_RESP_OKAY;
    end else if (write_fire) begin
      bresp_reg <= is_mapped(aw_word_reg) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  // ==========================================================================
  // Control registers
  // ==========================================================================

  reg  [           31:6] base_lo_reg;
  reg  [           31:0] base_hi_reg;
  reg  [           31:0] size_reg;
  reg  [RING_SIZE_W-1:0] size_eff_reg;
  reg  [ RING_IDX_W-1:0] tail_reg;
  reg                    tail_write_reg;
  reg                    abort_reg;
  reg  [      POS_W-1:0] box_x_reg;
  reg  [      POS_W-1:0] box_y_reg;
  reg  [      POS_W-1:0] box_z_reg;
  reg  [      POS_W-1:0] box_bx_reg;
  reg  [      POS_W-1:0] box_cx_reg;
  reg  [      POS_W-1:0] box_cy_reg;
  reg  [       R2_W-1:0] cutoff2_reg;
  reg  [       R2_W-1:0] floor2_reg;
  reg  [     CMAP_W-1:0] class_map_reg;

  wire                   abort_write = w_ctrl && w_bits[0];

  // Ring size limited to an even value from 2 to 65,536
  wire                   size_over = (size_reg > RING_SIZE_MAX);
  wire                   size_under = (size_reg[31:1] == 31'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      base_lo_reg    <= 26'd0;
      base_hi_reg    <= 32'd0;
      size_reg       <= 32'd0;
      size_eff_reg   <= 17'd2;
      tail_reg       <= {RING_IDX_W{1'b0}};
      tail_write_reg <= 1'b0;
      abort_reg      <= 1'b0;
      box_x_reg      <= {POS_W{1'b0}};
      box_y_reg      <= {POS_W{1'b0}};
      box_z_reg      <= {POS_W{1'b0}};
      box_bx_reg     <= {POS_W{1'b0}};
      box_cx_reg     <= {POS_W{1'b0}};
      box_cy_reg     <= {POS_W{1'b0}};
      cutoff2_reg    <= CUTOFF2_RESET;
      floor2_reg     <= {R2_W{1'b0}};
      class_map_reg  <= CMAP_RESET;
    end else begin
      tail_write_reg <= w_tail;
      abort_reg      <= abort_write && !status_abort_busy;

      if (w_base_lo) begin
        base_lo_reg <= (base_lo_reg & w_keep[31:6]) | w_new[31:6];
      end
      if (w_base_hi) begin
        base_hi_reg <= (base_hi_reg & w_keep) | w_new;
      end
      if (w_size) begin
        size_reg <= (size_reg & w_keep) | w_new;
      end
      if (size_over) begin
        size_eff_reg <= RING_SIZE_MAX[RING_SIZE_W-1:0];
      end else if (size_under) begin
        size_eff_reg <= 17'd2;
      end else begin
        size_eff_reg <= {size_reg[RING_SIZE_W-1:1], 1'b0};
      end

      // An abort clears the tail in the cycle of the write
      if (abort_write && !status_abort_busy) begin
        tail_reg <= {RING_IDX_W{1'b0}};
      end else if (w_tail) begin
        tail_reg <= (tail_reg & w_keep[RING_IDX_W-1:0]) | w_new[RING_IDX_W-1:0];
      end

      if (w_box_x) begin
        box_x_reg <= (box_x_reg & w_keep) | w_new;
      end
      if (w_box_y) begin
        box_y_reg <= (box_y_reg & w_keep) | w_new;
      end
      if (w_box_z) begin
        box_z_reg <= (box_z_reg & w_keep) | w_new;
      end
      if (w_box_bx) begin
        box_bx_reg <= (box_bx_reg & w_keep) | w_new;
      end
      if (w_box_cx) begin
        box_cx_reg <= (box_cx_reg & w_keep) | w_new;
      end
      if (w_box_cy) begin
        box_cy_reg <= (box_cy_reg & w_keep) | w_new;
      end
      if (w_cutoff2) begin
        cutoff2_reg <= (cutoff2_reg & w_keep) | w_new;
      end
      if (w_floor2) begin
        floor2_reg <= (floor2_reg & w_keep) | w_new;
      end
      if (w_class_map) begin
        class_map_reg <= (class_map_reg & w_keep[CMAP_W-1:0]) | w_new[CMAP_W-1:0];
      end
    end
  end

  assign ring_base       = {base_hi_reg, base_lo_reg, 6'd0};
  assign ring_size       = size_eff_reg;
  assign ring_tail       = tail_reg;
  assign ring_tail_write = tail_write_reg;
  assign abort_req       = abort_reg;
  assign box_x           = box_x_reg;
  assign box_y           = box_y_reg;
  assign box_z           = box_z_reg;
  assign box_bx          = box_bx_reg;
  assign box_cx          = box_cx_reg;
  assign box_cy          = box_cy_reg;
  assign cutoff2         = cutoff2_reg;
  assign floor2          = floor2_reg;
  assign class_map       = class_map_reg;

  // ==========================================================================
  // List build registers
  // ==========================================================================

  reg [31:0] grid_size_reg;
  reg [31:0] grid_ctrl_reg;
  reg [31:0] home_lo_reg;
  reg [31:0] home_hi_reg;
  reg [R2_W-1:0] list_cutoff2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_size_reg    <= GRID_SIZE_RESET;
      grid_ctrl_reg    <= GRID_CTRL_RESET;
      home_lo_reg      <= 32'd0;
      home_hi_reg      <= 32'd0;
      list_cutoff2_reg <= LIST_CUTOFF2_RESET;
    end else begin
      if (w_grid_size) begin
        grid_size_reg <= ((grid_size_reg & w_keep) | w_new) & GRID_SIZE_MASK;
      end
      if (w_grid_ctrl) begin
        grid_ctrl_reg <= ((grid_ctrl_reg & w_keep) | w_new) & GRID_CTRL_MASK;
      end
      if (w_home_lo) begin
        home_lo_reg <= ((home_lo_reg & w_keep) | w_new) & HOME_MASK;
      end
      if (w_home_hi) begin
        home_hi_reg <= ((home_hi_reg & w_keep) | w_new) & HOME_MASK;
      end
      if (w_list_cutoff2) begin
        list_cutoff2_reg <= (list_cutoff2_reg & w_keep) | w_new;
      end
    end
  end

  assign grid_size    = grid_size_reg;
  assign grid_ctrl    = grid_ctrl_reg;
  assign home_lo      = home_lo_reg;
  assign home_hi      = home_hi_reg;
  assign list_cutoff2 = list_cutoff2_reg;

  // ==========================================================================
  // Charge-spreading register
  // ==========================================================================

  reg [31:0] spread_grid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spread_grid_reg <= SPREAD_GRID_RESET;
    end else if (w_spread_grid) begin
      spread_grid_reg <= ((spread_grid_reg & w_keep) | w_new) & SPREAD_GRID_MASK;
    end
  end

  assign spread_grid = spread_grid_reg;

  // ==========================================================================
  // Interrupt, error capture and flags
  // ==========================================================================

  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [CAUSE_W-1:0] err_cause_reg;
  reg [ADDR_W-1:0] err_addr_reg;
  reg [1:0] flags_reg;

  wire [IRQ_W-1:0] irq_set = {irq_abort_set, err_set, irq_fence_set};
  wire [IRQ_W-1:0] irq_clear = w_irq_status ? w_bits[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  wire [  IRQ_W-1:0] irq_enable_next =
      w_irq_enable ? (irq_enable_reg & w_keep[IRQ_W-1:0]) | w_new[IRQ_W-1:0] : irq_enable_reg;
  wire [1:0] flags_clear = w_flags ? w_bits[1:0] : 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
      err_cause_reg  <= CAUSE_NONE;
      err_addr_reg   <= {ADDR_W{1'b0}};
      flags_reg      <= 2'b00;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
      if (err_set) begin
        err_cause_reg <= err_cause;
        err_addr_reg  <= err_addr;
      end else if (err_clear) begin
        err_cause_reg <= CAUSE_NONE;
        err_addr_reg  <= {ADDR_W{1'b0}};
      end
      flags_reg <= (flags_reg & ~flags_clear) | {flag_sat_set, flag_clamp_set};
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Event stage. A clear drops the events held here, so that a counter
  // cleared as it counts reads zero afterwards.
  reg             busy_evt_reg;
  reg             run_evt_reg;
  reg [EVT_W-1:0] issue_evt_reg;
  reg [EVT_W-1:0] bank_evt_reg;
  reg [EVT_W-1:0] empty_evt_reg;
  reg [EVT_W-1:0] credit_evt_reg;
  reg             issue_any_reg;
  reg             gap_reset_reg;
  reg             spread_evt_reg;

  function [EVT_W-1:0] popcount;
    input [NUM_PIPES-1:0] vector;
    integer k;
    begin
      popcount = {EVT_W{1'b0}};
      for (k = 0; k < NUM_PIPES; k = k + 1) begin
        popcount = popcount + {{(EVT_W - 1) {1'b0}}, vector[k]};
      end
    end
  endfunction

  function [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] count;
    input [EVT_W-1:0] step;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(CNT_W + 1 - EVT_W) {1'b0}}, step};
      sat_add = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    end
  endfunction

  wire cnt_clear = w_cnt_ctrl && w_bits[0];

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      busy_evt_reg   <= 1'b0;
      run_evt_reg    <= 1'b0;
      issue_evt_reg  <= {EVT_W{1'b0}};
      bank_evt_reg   <= {EVT_W{1'b0}};
      empty_evt_reg  <= {EVT_W{1'b0}};
      credit_evt_reg <= {EVT_W{1'b0}};
      issue_any_reg  <= 1'b0;
      gap_reset_reg  <= 1'b0;
      spread_evt_reg <= 1'b0;
    end else begin
      busy_evt_reg   <= status_busy;
      run_evt_reg    <= evt_run_active;
      issue_evt_reg  <= popcount(evt_issue);
      bank_evt_reg   <= popcount(evt_stall_bank);
      empty_evt_reg  <= popcount(evt_stall_empty);
      credit_evt_reg <= popcount(evt_stall_credit);
      issue_any_reg  <= |evt_issue;
      gap_reset_reg  <= evt_gap_reset;
      spread_evt_reg <= evt_spread_stall;
    end
  end

  // Count stage
  reg [CNT_W-1:0] cnt_busy_reg;
  reg [CNT_W-1:0] cnt_run_reg;
  reg [CNT_W-1:0] cnt_issue_reg;
  reg [CNT_W-1:0] cnt_bank_reg;
  reg [CNT_W-1:0] cnt_empty_reg;
  reg [CNT_W-1:0] cnt_credit_reg;
  reg [CNT_W-1:0] cnt_spread_reg;

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      cnt_busy_reg   <= {CNT_W{1'b0}};
      cnt_run_reg    <= {CNT_W{1'b0}};
      cnt_issue_reg  <= {CNT_W{1'b0}};
      cnt_bank_reg   <= {CNT_W{1'b0}};
      cnt_empty_reg  <= {CNT_W{1'b0}};
      cnt_credit_reg <= {CNT_W{1'b0}};
      cnt_spread_reg <= {CNT_W{1'b0}};
    end else begin
      cnt_busy_reg   <= sat_add(cnt_busy_reg, {{(EVT_W - 1) {1'b0}}, busy_evt_reg});
      cnt_run_reg    <= sat_add(cnt_run_reg, {{(EVT_W - 1) {1'b0}}, run_evt_reg});
      cnt_issue_reg  <= sat_add(cnt_issue_reg, issue_evt_reg);
      cnt_bank_reg   <= sat_add(cnt_bank_reg, bank_evt_reg);
      cnt_empty_reg  <= sat_add(cnt_empty_reg, empty_evt_reg);
      cnt_credit_reg <= sat_add(cnt_credit_reg, credit_evt_reg);
      cnt_spread_reg <= sat_add(cnt_spread_reg, {{(EVT_W - 1) {1'b0}}, spread_evt_reg});
    end
  end

  // Longest issue gap. A stretch is measured only from an issue to the next
  // issue with no gap reset in between.
  reg  [CNT_W-1:0] gap_reg;
  reg              gap_armed_reg;
  reg  [CNT_W-1:0] gap_max_reg;

  wire             gap_longer = (gap_reg > gap_max_reg);

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      gap_reg       <= {CNT_W{1'b0}};
      gap_armed_reg <= 1'b0;
      gap_max_reg   <= {CNT_W{1'b0}};
    end else if (gap_reset_reg) begin
      gap_reg       <= {CNT_W{1'b0}};
      gap_armed_reg <= issue_any_reg;
    end else if (issue_any_reg) begin
      gap_reg       <= {CNT_W{1'b0}};
      gap_armed_reg <= 1'b1;
      if (gap_armed_reg && gap_longer) begin
        gap_max_reg <= gap_reg;
      end
    end else if (gap_armed_reg) begin
      gap_reg <= sat_add(gap_reg, {{(EVT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  reg                    ar_full_reg;
  reg  [ WORD_IDX_W-1:0] ar_word_reg;
  reg                    arready_reg;
  reg                    rvalid_reg;
  reg  [AXIL_DATA_W-1:0] rdata_reg;
  reg  [            1:0] rresp_reg;
  reg  [AXIL_DATA_W-1:0] read_value;

  wire                   ar_take = s_axil_arvalid && arready_reg;
  wire                   rvalid_next = ar_full_reg || (rvalid_reg && !s_axil_rready);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      arready_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      ar_full_reg <= ar_take;
      arready_reg <= !ar_take && !rvalid_next;
      rvalid_reg  <= rvalid_next;
    end
  end

  always @(*) begin
    case ({
      ar_word_reg, 2'b00
    })
      REG_ID: read_value = ID_VALUE;
      REG_BUILD: read_value = BUILD_VALUE;
      REG_STATUS:
      read_value = {
        26'd0, status_runs, status_sweep, status_stopped, status_abort_busy, status_busy
      };
      REG_RING_BASE_LO: read_value = {base_lo_reg, 6'd0};
      REG_RING_BASE_HI: read_value = base_hi_reg;
      REG_RING_SIZE: read_value = size_reg;
      REG_RING_HEAD: read_value = {16'd0, ring_head};
      REG_RING_TAIL: read_value = {16'd0, tail_reg};
      REG_COMPLETED: read_value = completed;
      REG_IRQ_STATUS: read_value = {29'd0, irq_status_reg};
      REG_IRQ_ENABLE: read_value = {29'd0, irq_enable_reg};
      REG_ERR_CAUSE: read_value = {28'd0, err_cause_reg};
      REG_ERR_ADDR_LO: read_value = err_addr_reg[31:0];
      REG_ERR_ADDR_HI: read_value = err_addr_reg[63:32];
      REG_RUNS_STARTED: read_value = runs_started;
      REG_BOX_X: read_value = box_x_reg;
      REG_BOX_Y: read_value = box_y_reg;
      REG_BOX_Z: read_value = box_z_reg;
      REG_CUTOFF2: read_value = cutoff2_reg;
      REG_FLOOR2: read_value = floor2_reg;
      REG_CLASS_MAP: read_value = {8'd0, class_map_reg};
      REG_FLAGS: read_value = {30'd0, flags_reg};
      REG_LOADED: read_value = {9'd0, loaded};
      REG_ATOM_COUNT: read_value = {17'd0, atom_count};
      REG_CNT_BUSY: read_value = cnt_busy_reg;
      REG_CNT_RUN: read_value = cnt_run_reg;
      REG_CNT_ISSUE: read_value = cnt_issue_reg;
      REG_CNT_STALL_BANK: read_value = cnt_bank_reg;
      REG_CNT_STALL_EMPTY: read_value = cnt_empty_reg;
      REG_CNT_STALL_CREDIT: read_value = cnt_credit_reg;
      REG_CNT_GAP_MAX: read_value = gap_max_reg;
      REG_ENERGY_LO: read_value = energy_total[31:0];
      REG_ENERGY_HI: read_value = energy_total[63:32];
      REG_BOX_BX: read_value = box_bx_reg;
      REG_BOX_CX: read_value = box_cx_reg;
      REG_BOX_CY: read_value = box_cy_reg;
      REG_GRID_SIZE: read_value = grid_size_reg;
      REG_GRID_CTRL: read_value = grid_ctrl_reg;
      REG_HOME_LO: read_value = home_lo_reg;
      REG_HOME_HI: read_value = home_hi_reg;
      REG_LIST_CUTOFF2: read_value = list_cutoff2_reg;
      REG_LIST_NLISTS: read_value = list_nlists;
      REG_LIST_NPAIRS: read_value = list_npairs;
      REG_SPREAD_GRID: read_value = spread_grid_reg;
      REG_SPREAD_STALL: read_value = cnt_spread_reg;
      default: read_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_word_reg <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
    if (ar_full_reg) begin
      rdata_reg <= read_value;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rresp_reg <= AXI_RESP_OKAY;
    end else if (ar_full_reg) begin
      rresp_reg <= is_mapped(ar_word_reg) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Gating by rst_n keeps these low from the first cycle of a reset, before
  // the flops have seen it.
  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = wready_reg && rst_n;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = arready_reg && rst_n;
  assign s_axil_rvalid  = rvalid_reg && rst_n;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;
  assign irq            = irq_reg && rst_n;

endmodule
