// ============================================================================
// vmd_list_builder_chunks.v : range items, chunk issue and credits
// ============================================================================

module vmd_list_builder_chunks (
    clk,
    rst_n,
    drain,
    clear,
    active,
    begin_job,
    excl,
    row_take,
    range_rd_en,
    range_rd_addr,
    range_rd_data,
    range_ready,
    range_release,
    range_first,
    range_count,
    range_total,
    loader_done,
    bld_rd_valid,
    bld_rd_row,
    ck_valid,
    ck_lane_valid,
    ck_ipos_load,
    ck_ipos_bank,
    ck_i_first,
    ck_tag,
    credit_return,
    walk_end,
    chunks_idle
);

  parameter NUM_BANKS = 8;
  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam BANK_IDX_W = $clog2(NUM_BANKS);
  localparam LEN_W = BANK_IDX_W + 1;
  localparam ATOM_ROW_W = $clog2(MAX_ATOMS) - BANK_IDX_W;
  localparam CREDIT_CNT_W = 6;
  localparam ROW_CREDIT_W = 16;

  // Range tables
  localparam RANGE_IDX_W = 6;
  localparam RANGE_ADDR_W = RANGE_IDX_W + 1;
  localparam RANGE_W = ATOM_W + ATOM_CNT_W;

  // Range items: a range of one i atom, or the end of the walk
  localparam ITEM_START_LSB = 0;
  localparam ITEM_LEN_LSB = ATOM_CNT_W;
  localparam ITEM_I_LSB = 2 * ATOM_CNT_W;
  localparam ITEM_FIRST_BIT = ITEM_I_LSB + ATOM_W;
  localparam ITEM_LAST_BIT = ITEM_FIRST_BIT + 1;
  localparam ITEM_END_BIT = ITEM_FIRST_BIT + 2;
  localparam ITEM_W = ITEM_END_BIT + 1;
  localparam ITEM_DEPTH = 4;
  localparam ITEM_CNT_W = 3;

  // Feeder states
  localparam FD_STATE_W = 2;
  localparam FD_WAIT = 2'd0;
  localparam FD_READ = 2'd1;
  localparam FD_END = 2'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire clear;
  input wire active;
  input wire begin_job;
  input wire excl;
  input wire row_take;

  // Range tables
  output wire range_rd_en;
  output wire [RANGE_ADDR_W-1:0] range_rd_addr;
  input wire [RANGE_W-1:0] range_rd_data;
  input wire [1:0] range_ready;
  output reg [1:0] range_release;
  input wire [2*ATOM_W-1:0] range_first;
  input wire [2*ATOM_CNT_W-1:0] range_count;
  input wire [2*RANGE_IDX_W-1:0] range_total;
  input wire loader_done;

  // Atom store reads and chunks
  output wire [NUM_BANKS-1:0] bld_rd_valid;
  output wire [NUM_BANKS*ROW_W-1:0] bld_rd_row;
  output wire ck_valid;
  output wire [NUM_BANKS-1:0] ck_lane_valid;
  output wire ck_ipos_load;
  output wire [BANK_IDX_W-1:0] ck_ipos_bank;
  output wire ck_i_first;
  output wire [LB_TAG_W-1:0] ck_tag;
  input wire credit_return;

  // Status
  output wire walk_end;
  output wire chunks_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  wire                       live;

  // Feeder
  reg  [     FD_STATE_W-1:0] fd_state_reg;
  reg                        fd_buf_reg;
  reg  [    RANGE_IDX_W-1:0] fd_k_reg;
  reg  [    RANGE_IDX_W-1:0] fd_k_last_reg;
  reg  [     ATOM_CNT_W-1:0] fd_offset_reg;
  reg  [     ATOM_CNT_W-1:0] fd_offset_last_reg;
  reg  [         ATOM_W-1:0] fd_i_reg;
  reg                        fd_pend_reg;
  reg                        fd_pend_own_reg;
  reg                        fd_pend_last_reg;
  reg  [         ATOM_W-1:0] fd_pend_i_reg;
  reg  [     ATOM_CNT_W-1:0] fd_pend_offset_reg;
  reg                        fd_first_pending_reg;
  wire                       fd_space;
  wire                       fd_read;
  wire                       fd_cell_done;
  wire                       fd_begin;
  wire                       fd_end_push;
  wire [     ATOM_CNT_W-1:0] data_start;
  wire [     ATOM_CNT_W-1:0] data_len;
  wire [     ATOM_CNT_W-1:0] own_start;
  wire [     ATOM_CNT_W-1:0] own_len;
  wire [     ATOM_CNT_W-1:0] item_start;
  wire [     ATOM_CNT_W-1:0] item_len;
  wire                       item_first;
  wire                       item_drop;
  wire                       item_push;
  wire [         ITEM_W-1:0] item_in;
  wire                       item_valid;
  wire [         ITEM_W-1:0] item_head;
  wire                       item_pop;
  // Read only by the bound checker, as the feeder counts the room itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       item_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     ITEM_CNT_W-1:0] item_count;

  // Current and next range
  reg                        cur_valid_reg;
  reg                        cur_end_reg;
  reg                        cur_first_reg;
  reg                        cur_last_reg;
  reg  [         ATOM_W-1:0] cur_i_reg;
  reg  [     ATOM_CNT_W-1:0] cur_s_reg;
  reg  [     ATOM_CNT_W-1:0] cur_rem_reg;
  reg                        nxt_valid_reg;
  reg                        nxt_end_reg;
  reg                        nxt_first_reg;
  reg                        nxt_last_reg;
  reg  [         ATOM_W-1:0] nxt_i_reg;
  reg  [     ATOM_CNT_W-1:0] nxt_s_reg;
  reg  [     ATOM_CNT_W-1:0] nxt_rem_reg;
  wire                       head_first;
  wire                       head_end;
  wire                       head_last;
  wire [         ATOM_W-1:0] head_i;
  wire [     ATOM_CNT_W-1:0] head_s;
  wire [     ATOM_CNT_W-1:0] head_rem;
  wire                       keep_cur;
  wire                       nxt_left;
  wire [     ATOM_CNT_W-1:0] nxt_s_left;
  wire [     ATOM_CNT_W-1:0] nxt_rem_left;

  // Plan
  reg                        ipos_ahead_reg;
  reg  [   CREDIT_CNT_W-1:0] credit_reg;
  reg  [   ROW_CREDIT_W-1:0] row_credit_reg;
  wire                       plan_ok;
  wire                       issue_end;
  wire                       issue_ipos;
  wire                       row_wait;
  wire                       issue_chunk;
  wire                       issue;
  wire                       a_full;
  wire [          LEN_W-1:0] a_len;
  wire [         ATOM_W-1:0] a_start;
  wire [     BANK_IDX_W-1:0] a_end_bank;
  wire [          LEN_W-1:0] free_len;
  wire [     BANK_IDX_W-1:0] b_offset;
  wire [          LEN_W-1:0] b_room;
  wire                       b_short;
  wire                       b_take;
  wire                       b_all;
  wire [          LEN_W-1:0] b_len;
  wire [         ATOM_W-1:0] b_start;
  wire [     ATOM_ROW_W-1:0] a_row;
  wire [     ATOM_ROW_W-1:0] a_row_next;
  wire [     ATOM_ROW_W-1:0] b_row;
  wire [     ATOM_ROW_W-1:0] b_row_next;
  wire [      NUM_BANKS-1:0] a_lanes;
  wire [      NUM_BANKS-1:0] b_lanes;
  wire [      NUM_BANKS-1:0] chunk_lanes;
  wire [NUM_BANKS*ROW_W-1:0] chunk_rows;
  wire                       chunk_first;
  wire                       chunk_last;
  wire                       next_valid;
  wire                       next_first;
  wire                       next_end;
  wire [         ATOM_W-1:0] next_i;
  wire                       ride;
  // Atoms stay below MAX_ATOMS, so the top bits of a record's atom are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         ATOM_W-1:0] ipos_atom;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     BANK_IDX_W-1:0] ipos_bank;
  wire [     ATOM_ROW_W-1:0] ipos_row;
  reg  [      NUM_BANKS-1:0] plan_rd_valid;
  reg  [       LB_TAG_W-1:0] plan_tag;

  // Read and chunk stages
  reg                        iss_valid_reg;
  reg  [      NUM_BANKS-1:0] iss_rd_valid_reg;
  reg  [NUM_BANKS*ROW_W-1:0] iss_rd_row_reg;
  reg  [      NUM_BANKS-1:0] iss_lanes_reg;
  reg                        iss_ipos_reg;
  reg  [     BANK_IDX_W-1:0] iss_ipos_bank_reg;
  reg                        iss_first_reg;
  reg  [       LB_TAG_W-1:0] iss_tag_reg;
  reg                        ck_valid_reg;
  reg  [      NUM_BANKS-1:0] ck_lanes_reg;
  reg                        ck_ipos_reg;
  reg  [     BANK_IDX_W-1:0] ck_ipos_bank_reg;
  reg                        ck_first_reg;
  reg  [       LB_TAG_W-1:0] ck_tag_reg;

  assign live = rst_n && !drain;

  // ==========================================================================
  // Feeder: range items of each i atom
  // ==========================================================================

  // Every i atom of a cell reads the whole table again. Its own range starts
  // at i + 1 and is dropped when empty, unless it is the atom's only range,
  // so that every atom sends at least one item.
  assign fd_space = ({1'b0, item_count} + {{ITEM_CNT_W{1'b0}}, fd_pend_reg}) < ITEM_DEPTH;
  assign fd_read = active && (fd_state_reg == FD_READ) && fd_space;
  assign fd_cell_done  = fd_read && (fd_k_reg == fd_k_last_reg) && (fd_offset_reg == fd_offset_last_reg);
  assign fd_begin = active && (fd_state_reg == FD_WAIT) && range_ready[fd_buf_reg];
  assign fd_end_push   = active && (fd_state_reg == FD_WAIT) && !range_ready[fd_buf_reg] && loader_done &&
      !fd_pend_reg && fd_space;
  assign range_rd_en = fd_read;
  assign range_rd_addr = {fd_buf_reg, fd_k_reg};

  always @(*) begin
    range_release = 2'b00;
    range_release[fd_buf_reg] = fd_cell_done;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fd_state_reg <= FD_WAIT;
      fd_buf_reg   <= 1'b0;
      fd_pend_reg  <= 1'b0;
    end else begin
      fd_pend_reg <= fd_read;
      case (fd_state_reg)
        FD_WAIT: begin
          if (fd_begin) begin
            fd_state_reg <= FD_READ;
          end else if (fd_end_push) begin
            fd_state_reg <= FD_END;
          end
        end
        FD_READ: begin
          if (fd_cell_done) begin
            fd_state_reg <= FD_WAIT;
            fd_buf_reg   <= !fd_buf_reg;
          end
        end
        default: begin
          fd_state_reg <= fd_state_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (fd_begin) begin
      fd_k_reg           <= {RANGE_IDX_W{1'b0}};
      fd_k_last_reg      <= range_total[fd_buf_reg*RANGE_IDX_W+:RANGE_IDX_W] - 1'b1;
      fd_offset_reg      <= {ATOM_CNT_W{1'b0}};
      fd_offset_last_reg <= range_count[fd_buf_reg*ATOM_CNT_W+:ATOM_CNT_W] - 1'b1;
      fd_i_reg           <= range_first[fd_buf_reg*ATOM_W+:ATOM_W];
    end else if (fd_read) begin
      if (fd_k_reg != fd_k_last_reg) begin
        fd_k_reg <= fd_k_reg + 1'b1;
      end else begin
        fd_k_reg      <= {RANGE_IDX_W{1'b0}};
        fd_offset_reg <= fd_offset_reg + 1'b1;
        fd_i_reg      <= fd_i_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fd_read) begin
      fd_pend_own_reg    <= (fd_k_reg == 0);
      fd_pend_last_reg   <= (fd_k_reg == fd_k_last_reg);
      fd_pend_i_reg      <= fd_i_reg;
      fd_pend_offset_reg <= fd_offset_reg;
    end
  end

  // Item of the returned entry. The end item carries zero fields.
  assign data_start = {1'b0, range_rd_data[0+:ATOM_W]};
  assign data_len   = range_rd_data[ATOM_W+:ATOM_CNT_W];
  assign own_start  = {1'b0, fd_pend_i_reg} + 1'b1;
  assign own_len    = data_len + ~fd_pend_offset_reg;
  assign item_start = fd_pend_own_reg ? own_start : data_start;
  assign item_len   = fd_pend_own_reg ? own_len : data_len;
  assign item_first = fd_pend_own_reg || fd_first_pending_reg;
  assign item_drop  = fd_pend_own_reg && (own_len == 0) && !fd_pend_last_reg;
  assign item_push  = (fd_pend_reg && !item_drop) || fd_end_push;

  always @(posedge clk) begin
    if (fd_pend_reg) begin
      fd_first_pending_reg <= item_drop;
    end
  end

  assign item_in[ITEM_START_LSB+:ATOM_CNT_W] = fd_end_push ? {ATOM_CNT_W{1'b0}} : item_start;
  assign item_in[ITEM_LEN_LSB+:ATOM_CNT_W]   = fd_end_push ? {ATOM_CNT_W{1'b0}} : item_len;
  assign item_in[ITEM_I_LSB+:ATOM_W]         = fd_end_push ? {ATOM_W{1'b0}} : fd_pend_i_reg;
  assign item_in[ITEM_FIRST_BIT]             = item_first && !fd_end_push;
  assign item_in[ITEM_LAST_BIT]              = fd_pend_last_reg && !fd_end_push;
  assign item_in[ITEM_END_BIT]               = fd_end_push;

  vmd_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_DEPTH),
      .CNT_W(ITEM_CNT_W)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (item_push),
      .in_ready (item_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item_head),
      .count    (item_count)
  );

  assign head_first = item_head[ITEM_FIRST_BIT];
  assign head_end = item_head[ITEM_END_BIT];
  assign head_last = item_head[ITEM_LAST_BIT];
  assign head_i = item_head[ITEM_I_LSB+:ATOM_W];
  assign head_s = item_head[ITEM_START_LSB+:ATOM_CNT_W];
  assign head_rem = item_head[ITEM_LEN_LSB+:ATOM_CNT_W];

  // ==========================================================================
  // Chunk plan
  // ==========================================================================

  // The first chunk of an i atom waits for the atom's record read and, with
  // exclusions, for its row to have reached the packer.
  assign plan_ok = active && cur_valid_reg && (credit_reg != 0);
  assign issue_end = plan_ok && cur_end_reg;
  assign issue_ipos = plan_ok && !cur_end_reg && cur_first_reg && !ipos_ahead_reg;
  assign row_wait = excl && (row_credit_reg == 0);
  assign issue_chunk = plan_ok && !cur_end_reg && !(cur_first_reg && (!ipos_ahead_reg || row_wait));
  assign issue = issue_end || issue_ipos || issue_chunk;

  // Range A: the next NUM_BANKS candidates of the current range
  assign a_full = (cur_rem_reg > NUM_BANKS[ATOM_CNT_W-1:0]);
  assign a_len = a_full ? NUM_BANKS[LEN_W-1:0] : cur_rem_reg[LEN_W-1:0];
  assign a_start = cur_s_reg[ATOM_W-1:0];
  assign a_end_bank = a_start[BANK_IDX_W-1:0] + a_len[BANK_IDX_W-1:0];

  // Range B: the lanes that A leaves idle are the banks from A's end on. They
  // take the start of the atom's next range when its first banks lie there.
  assign free_len = NUM_BANKS[LEN_W-1:0] - a_len;
  assign b_offset = nxt_s_reg[BANK_IDX_W-1:0] - a_end_bank;
  assign b_room = free_len - {1'b0, b_offset};
  assign b_short = (nxt_rem_reg <= {{(ATOM_CNT_W - LEN_W) {1'b0}}, b_room});
  assign b_take     = issue_chunk && !a_full && !cur_last_reg && nxt_valid_reg && !nxt_first_reg &&
      !nxt_end_reg && ({1'b0, b_offset} < free_len);
  assign b_all = b_take && b_short;
  assign b_len = !b_take ? {LEN_W{1'b0}} : b_short ? nxt_rem_reg[LEN_W-1:0] : b_room;
  assign b_start = nxt_s_reg[ATOM_W-1:0];

  // Lane b takes the atom of a range that sits in bank b, each range part
  // being at most NUM_BANKS consecutive atoms. An atom below the start's bank
  // lies in the next row. The lanes are gated by the issue so that the
  // unreset range registers never reach the bank enables.
  assign a_row = a_start[BANK_IDX_W+:ATOM_ROW_W];
  assign a_row_next = a_row + 1'b1;
  assign b_row = b_start[BANK_IDX_W+:ATOM_ROW_W];
  assign b_row_next = b_row + 1'b1;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_BANKS; lane = lane + 1) begin : g_lane
      localparam [BANK_IDX_W-1:0] BANK = lane;
      wire [BANK_IDX_W-1:0] a_offset = BANK - a_start[BANK_IDX_W-1:0];
      wire [BANK_IDX_W-1:0] b_lane_offset = BANK - b_start[BANK_IDX_W-1:0];
      wire [  BANK_IDX_W:0] a_sum = {1'b0, a_start[BANK_IDX_W-1:0]} + {1'b0, a_offset};
      wire [  BANK_IDX_W:0] b_sum = {1'b0, b_start[BANK_IDX_W-1:0]} + {1'b0, b_lane_offset};
      wire [ATOM_ROW_W-1:0] a_lane_row = a_sum[BANK_IDX_W] ? a_row_next : a_row;
      wire [ATOM_ROW_W-1:0] b_lane_row = b_sum[BANK_IDX_W] ? b_row_next : b_row;
      assign a_lanes[lane] = issue_chunk && ({1'b0, a_offset} < a_len);
      assign b_lanes[lane] = b_take && ({1'b0, b_lane_offset} < b_len);
      assign chunk_rows[lane*ROW_W+:ROW_W] = {
        {(ROW_W - ATOM_ROW_W) {1'b0}},
        b_lanes[lane] ? b_lane_row : a_lanes[lane] ? a_lane_row : ipos_row
      };
    end
  endgenerate

  assign chunk_lanes = a_lanes | b_lanes;
  assign chunk_first = cur_first_reg;
  assign chunk_last = b_take ? (b_all && nxt_last_reg) : (cur_last_reg && !a_full);

  // The next atom's record rides on this atom's last chunk when its bank is
  // free there. Its first item follows the range that ends the atom.
  assign next_valid = b_all ? item_valid : nxt_valid_reg;
  assign next_first = b_all ? head_first : nxt_first_reg;
  assign next_end = b_all ? head_end : nxt_end_reg;
  assign next_i = b_all ? head_i : nxt_i_reg;
  assign ride       = issue_chunk && chunk_last && next_valid && next_first && !next_end &&
      !chunk_lanes[next_i[BANK_IDX_W-1:0]];
  assign ipos_atom = issue_ipos ? cur_i_reg : next_i;
  assign ipos_bank = ipos_atom[BANK_IDX_W-1:0];
  assign ipos_row = ipos_atom[BANK_IDX_W+:ATOM_ROW_W];

  // A bank that takes no candidate reads the record's row, so the ride
  // decision only sets its enable.
  always @(*) begin
    plan_rd_valid = chunk_lanes;
    if (issue_ipos || ride) begin
      plan_rd_valid[ipos_bank] = 1'b1;
    end
  end

  always @(*) begin
    plan_tag = {LB_TAG_W{1'b0}};
    plan_tag[LB_TAG_I_LSB+:ATOM_W] = cur_i_reg;
    plan_tag[LB_TAG_FIRST_BIT] = issue_chunk && chunk_first;
    plan_tag[LB_TAG_LAST_BIT] = issue_chunk && chunk_last;
    plan_tag[LB_TAG_END_BIT] = issue_end;
    if (issue_chunk) begin
      plan_tag[LB_TAG_A_START_LSB+:ATOM_W] = a_start;
      plan_tag[LB_TAG_A_LEN_LSB+:LB_LEN_W] = {{(LB_LEN_W - LEN_W) {1'b0}}, a_len};
    end
    if (b_take) begin
      plan_tag[LB_TAG_B_START_LSB+:ATOM_W] = b_start;
      plan_tag[LB_TAG_B_LEN_LSB+:LB_LEN_W] = {{(LB_LEN_W - LEN_W) {1'b0}}, b_len};
    end
    if (issue_end) begin
      plan_tag[LB_TAG_I_LSB+:ATOM_W] = {ATOM_W{1'b0}};
    end
  end

  // ==========================================================================
  // Current and next range
  // ==========================================================================

  // Both registers refill from the item FIFO in order, one item a cycle. When
  // B takes the whole next range, the current range is refilled straight
  // from the FIFO and the next range a cycle later.
  assign keep_cur     = cur_valid_reg && !issue_end && !(issue_chunk && !a_full);
  assign nxt_left     = nxt_valid_reg && !b_all;
  assign nxt_s_left   = nxt_s_reg + {{(ATOM_CNT_W - LEN_W) {1'b0}}, b_len};
  assign nxt_rem_left = nxt_rem_reg - {{(ATOM_CNT_W - LEN_W) {1'b0}}, b_len};
  assign item_pop     = item_valid && (!keep_cur || !nxt_valid_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      cur_valid_reg <= 1'b0;
      nxt_valid_reg <= 1'b0;
    end else if (keep_cur) begin
      nxt_valid_reg <= nxt_valid_reg || item_valid;
    end else if (nxt_left) begin
      cur_valid_reg <= 1'b1;
      nxt_valid_reg <= item_valid;
    end else begin
      cur_valid_reg <= item_valid;
      nxt_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (keep_cur) begin
      if (issue_chunk) begin
        cur_first_reg <= 1'b0;
        cur_s_reg     <= cur_s_reg + NUM_BANKS[ATOM_CNT_W-1:0];
        cur_rem_reg   <= cur_rem_reg - NUM_BANKS[ATOM_CNT_W-1:0];
      end
    end else if (nxt_left) begin
      cur_end_reg   <= nxt_end_reg;
      cur_first_reg <= nxt_first_reg;
      cur_last_reg  <= nxt_last_reg;
      cur_i_reg     <= nxt_i_reg;
      cur_s_reg     <= nxt_s_left;
      cur_rem_reg   <= nxt_rem_left;
    end else begin
      cur_end_reg   <= head_end;
      cur_first_reg <= head_first;
      cur_last_reg  <= head_last;
      cur_i_reg     <= head_i;
      cur_s_reg     <= head_s;
      cur_rem_reg   <= head_rem;
    end
  end

  always @(posedge clk) begin
    if (item_pop && (nxt_left || (keep_cur && !nxt_valid_reg))) begin
      nxt_end_reg   <= head_end;
      nxt_first_reg <= head_first;
      nxt_last_reg  <= head_last;
      nxt_i_reg     <= head_i;
      nxt_s_reg     <= head_s;
      nxt_rem_reg   <= head_rem;
    end
  end

  // ==========================================================================
  // Credits, record reads and rows
  // ==========================================================================

  // Credits of the last walk's chunks come back after its end chunk, so they
  // are set again only by reset and drain.
  always @(posedge clk) begin
    if (!rst_n || drain) begin
      credit_reg <= LB_CREDITS[CREDIT_CNT_W-1:0];
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_CNT_W - 1) {1'b0}}, issue} +
          {{(CREDIT_CNT_W - 1) {1'b0}}, credit_return};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drain || begin_job) begin
      ipos_ahead_reg <= 1'b0;
      row_credit_reg <= {ROW_CREDIT_W{1'b0}};
    end else begin
      if (ride || issue_ipos) begin
        ipos_ahead_reg <= 1'b1;
      end else if (issue_chunk && chunk_first) begin
        ipos_ahead_reg <= 1'b0;
      end
      row_credit_reg <= row_credit_reg + {{(ROW_CREDIT_W - 1) {1'b0}}, row_take} -
          {{(ROW_CREDIT_W - 1) {1'b0}}, issue_chunk && chunk_first && excl};
    end
  end

  // ==========================================================================
  // Read and chunk stages
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n || drain) begin
      iss_valid_reg    <= 1'b0;
      iss_rd_valid_reg <= {NUM_BANKS{1'b0}};
      ck_valid_reg     <= 1'b0;
    end else begin
      iss_valid_reg    <= issue;
      iss_rd_valid_reg <= plan_rd_valid;
      ck_valid_reg     <= iss_valid_reg;
    end
  end

  always @(posedge clk) begin
    iss_rd_row_reg    <= chunk_rows;
    iss_lanes_reg     <= chunk_lanes;
    iss_ipos_reg      <= issue_ipos || ride;
    iss_ipos_bank_reg <= ipos_bank;
    iss_first_reg     <= issue_chunk && chunk_first;
    iss_tag_reg       <= plan_tag;

    ck_lanes_reg      <= iss_lanes_reg;
    ck_ipos_reg       <= iss_ipos_reg;
    ck_ipos_bank_reg  <= iss_ipos_bank_reg;
    ck_first_reg      <= iss_first_reg;
    ck_tag_reg        <= iss_tag_reg;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign bld_rd_valid  = live ? iss_rd_valid_reg : {NUM_BANKS{1'b0}};
  assign bld_rd_row    = iss_rd_row_reg;

  assign ck_valid      = live && ck_valid_reg;
  assign ck_lane_valid = ck_lanes_reg;
  assign ck_ipos_load  = ck_ipos_reg;
  assign ck_ipos_bank  = ck_ipos_bank_reg;
  assign ck_i_first    = ck_first_reg;
  assign ck_tag        = ck_tag_reg;

  assign walk_end      = issue_end;
  assign chunks_idle   = !iss_valid_reg && !ck_valid_reg;

endmodule
