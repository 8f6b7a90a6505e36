// ============================================================================
// vmd_desc_engine_fetch.v : ring fetch, descriptor decode and queue
// ============================================================================

// One fetch job is outstanding at a time. It covers descriptors that are
// handed over and fit in the queue, does not cross the ring end or a 1 KB
// boundary, and is therefore a single AXI read. A failed read reports its
// first descriptor not yet delivered. A beat whose upper descriptor is not
// handed over yet is read again for that descriptor later.
module vmd_desc_engine_fetch (
    clk,
    rst_n,
    ring_base,
    ring_size,
    ring_tail,
    enable,
    flush,
    drain,
    dfetch_req_valid,
    dfetch_req_ready,
    dfetch_req_addr,
    dfetch_req_beats,
    desc_valid,
    desc_ready,
    desc_data,
    fetch_err,
    pop,
    mark_valid,
    mark_offset,
    list_offset,
    queue_count,
    head_kind,
    head_irq,
    head_clear,
    head_energy,
    head_virial,
    head_option,
    head_groups,
    head_arg,
    head_count,
    head_addr,
    head_npairs,
    head_cause,
    head_index,
    head_idx_addr,
    head_cell_addr,
    list_kind,
    list_cause,
    list_option,
    list_addr,
    list_beats
);

  parameter MAX_ATOMS = 4096;

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes and layout
  // ==========================================================================

  localparam QDEPTH = 8;
  localparam QPTR_W = 3;
  localparam QCNT_W = 4;
  localparam KIND_W = 4;
  localparam LIST_BEATS_W = JOB_BEATS_W;
  localparam WORDS_W = DESC_COUNT_W + 2;
  localparam ADDR_HI_W = ADDR_W - BEAT_BYTES_LOG2;
  localparam ENTRY_FLAGS_W = DESC_GROUPS_BIT - DESC_IRQ_BIT + 1;
  localparam CELL_HI_W = ADDR_W - DESC_NPAIRS_W;
  localparam CELL_HI_LSB = DESC_CELL_LSB + DESC_NPAIRS_W;
  localparam [QCNT_W-1:0] QDEPTH_COUNT = QDEPTH;

  // Queue entry fields
  localparam E_KIND_LSB = 0;
  localparam E_IRQ_BIT = E_KIND_LSB + KIND_W;
  localparam E_CLEAR_BIT = E_IRQ_BIT + 1;
  localparam E_ENERGY_BIT = E_CLEAR_BIT + 1;
  localparam E_VIRIAL_BIT = E_ENERGY_BIT + 1;
  localparam E_OPTION_BIT = E_VIRIAL_BIT + 1;
  localparam E_GROUPS_BIT = E_OPTION_BIT + 1;
  localparam E_ARG_LSB = E_GROUPS_BIT + 1;
  localparam E_COUNT_LSB = E_ARG_LSB + DESC_ARG_W;
  localparam E_ADDR_LSB = E_COUNT_LSB + DESC_COUNT_W;
  localparam E_NPAIRS_LSB = E_ADDR_LSB + ADDR_HI_W;
  localparam E_BEATS_LSB = E_NPAIRS_LSB + DESC_NPAIRS_W;
  localparam E_CAUSE_LSB = E_BEATS_LSB + LIST_BEATS_W;
  localparam E_INDEX_LSB = E_CAUSE_LSB + CAUSE_W;
  localparam E_IDX_ADDR_LSB = E_INDEX_LSB + RING_IDX_W;
  localparam E_CELL_HI_LSB = E_IDX_ADDR_LSB + ADDR_HI_W;
  localparam ENTRY_W = E_CELL_HI_LSB + CELL_HI_W;

  // Fetch states
  localparam FS_IDLE = 3'd0;
  localparam FS_CALC_A = 3'd1;
  localparam FS_CALC_B = 3'd2;
  localparam FS_CALC_C = 3'd3;
  localparam FS_REQ = 3'd4;
  localparam FS_WAIT = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [ADDR_W-1:0] ring_base;
  input wire [RING_SIZE_W-1:0] ring_size;
  input wire [RING_IDX_W-1:0] ring_tail;
  input wire enable;
  input wire flush;
  input wire drain;
  output wire dfetch_req_valid;
  input wire dfetch_req_ready;
  output wire [ADDR_W-1:0] dfetch_req_addr;
  output wire [JOB_BEATS_W-1:0] dfetch_req_beats;
  input wire desc_valid;
  output wire desc_ready;
  input wire [BEAT_W-1:0] desc_data;
  input wire fetch_err;
  input wire pop;
  input wire mark_valid;
  input wire [QPTR_W-1:0] mark_offset;
  // The cursor never reaches offset 8, which names no entry.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QCNT_W-1:0] list_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [QCNT_W-1:0] queue_count;
  output wire [KIND_W-1:0] head_kind;
  output wire head_irq;
  output wire head_clear;
  output wire head_energy;
  output wire head_virial;
  output wire head_option;
  output wire head_groups;
  output wire [DESC_ARG_W-1:0] head_arg;
  output wire [DESC_COUNT_W-1:0] head_count;
  output wire [ADDR_W-1:0] head_addr;
  output wire [DESC_NPAIRS_W-1:0] head_npairs;
  output wire [CAUSE_W-1:0] head_cause;
  output wire [RING_IDX_W-1:0] head_index;
  output wire [ADDR_W-1:0] head_idx_addr;
  output wire [ADDR_W-1:0] head_cell_addr;
  output wire [KIND_W-1:0] list_kind;
  output wire [CAUSE_W-1:0] list_cause;
  output wire list_option;
  output wire [ADDR_W-1:0] list_addr;
  output wire [LIST_BEATS_W-1:0] list_beats;

  // ==========================================================================
  // Fetch job
  // ==========================================================================

  reg [2:0] fstate_reg;
  reg [RING_IDX_W-1:0] fetch_index_reg;
  reg halt_reg;
  reg [QCNT_W-1:0] alloc_reg;

  // Job sizing, over three cycles so that each holds one add
  reg [RING_IDX_W-1:0] tail_reg;
  reg [RING_SIZE_W:0] tail_gap_reg;
  reg [RING_SIZE_W-1:0] to_end_reg;
  reg [RING_SIZE_W-1:0] avail_reg;
  reg [31:0] addr_lo_reg;
  reg addr_carry_reg;
  reg [31:0] addr_hi_reg;
  reg [QCNT_W-1:0] job_size;

  // Outstanding job
  reg req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg;
  reg [QCNT_W-1:0] req_beats_reg;
  reg [QCNT_W-1:0] job_left_reg;
  reg job_skip_reg;
  reg [RING_IDX_W-1:0] job_beat_index_reg;
  reg [RING_IDX_W-1:0] job_next_reg;
  reg err_seen_reg;
  reg [1:0] err_quiet_reg;

  wire live = !drain && !flush;
  wire beat_take = desc_valid && (fstate_reg == FS_WAIT) && live;
  wire lane0_valid = !job_skip_reg;
  wire [QCNT_W-1:0] left_after0 = job_left_reg - {{(QCNT_W - 1) {1'b0}}, lane0_valid};
  wire lane1_valid = (left_after0 != {QCNT_W{1'b0}});
  wire [    QCNT_W-1:0] beat_count = {{(QCNT_W - 1) {1'b0}}, lane0_valid} +
      {{(QCNT_W - 1) {1'b0}}, lane1_valid};
  wire job_last_beat = beat_take && (job_left_reg == beat_count);

  // Beats of a failed read that landed before its error can still arrive a
  // few cycles after the error. The error entry goes in after four cycles
  // without a beat, at the first descriptor not delivered.
  wire err_take = err_seen_reg && (err_quiet_reg == 2'd3) && !desc_valid &&
      (fstate_reg == FS_WAIT) && live;
  wire [QCNT_W-1:0] free_slots = QDEPTH_COUNT - alloc_reg;
  wire pop_take = pop && !flush;
  wire [QCNT_W-1:0] alloc_drop = {{(QCNT_W - 1) {1'b0}}, pop_take};

  // Descriptors up to the next 1 KB boundary, from the beat of the first one
  wire [4:0] kb_beats = 5'd16 - {1'b0, addr_lo_reg[9:6]};
  wire [5:0] kb_descs = {kb_beats, 1'b0} - {5'd0, fetch_index_reg[0]};

  // Smallest of the limits on the job size
  always @(*) begin
    job_size = free_slots;
    if (avail_reg < {{(RING_SIZE_W - QCNT_W) {1'b0}}, job_size}) begin
      job_size = avail_reg[QCNT_W-1:0];
    end
    if (to_end_reg < {{(RING_SIZE_W - QCNT_W) {1'b0}}, job_size}) begin
      job_size = to_end_reg[QCNT_W-1:0];
    end
    if (kb_descs < {{(6 - QCNT_W) {1'b0}}, job_size}) begin
      job_size = kb_descs[QCNT_W-1:0];
    end
  end

  wire job_wraps = ({{(RING_SIZE_W - QCNT_W) {1'b0}}, job_size} == to_end_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fstate_reg         <= FS_IDLE;
      fetch_index_reg    <= {RING_IDX_W{1'b0}};
      halt_reg           <= 1'b0;
      alloc_reg          <= {QCNT_W{1'b0}};
      req_valid_reg      <= 1'b0;
      job_left_reg       <= {QCNT_W{1'b0}};
      job_skip_reg       <= 1'b0;
      job_beat_index_reg <= {RING_IDX_W{1'b0}};
      job_next_reg       <= {RING_IDX_W{1'b0}};
      err_seen_reg       <= 1'b0;
      err_quiet_reg      <= 2'd0;
    end else begin
      alloc_reg <= alloc_reg - alloc_drop;

      case (fstate_reg)
        // Wait here for descriptors handed over instead of polling, so that
        // a fetch follows its doorbell by a fixed delay whatever came before
        FS_IDLE: begin
          err_seen_reg  <= 1'b0;
          err_quiet_reg <= 2'd0;
          if (enable && !halt_reg && !drain && (ring_tail != fetch_index_reg)) begin
            fstate_reg <= FS_CALC_A;
          end
        end

        // Distance to the tail and to the ring end, low address half
        FS_CALC_A: begin
          tail_reg <= ring_tail;
          tail_gap_reg <= {2'b00, ring_tail} - {2'b00, fetch_index_reg};
          to_end_reg <= ring_size - {1'b0, fetch_index_reg};
          {addr_carry_reg, addr_lo_reg} <= {1'b0, ring_base[31:0]} +
              {12'd0, fetch_index_reg[RING_IDX_W-1:1], 6'd0};
          fstate_reg <= drain ? FS_IDLE : FS_CALC_B;
        end

        // Handed-over descriptors, high address half
        FS_CALC_B: begin
          avail_reg <= tail_gap_reg[RING_SIZE_W] ? to_end_reg + {1'b0, tail_reg} :
              tail_gap_reg[RING_SIZE_W-1:0];
          addr_hi_reg <= ring_base[63:32] + {31'd0, addr_carry_reg};
          fstate_reg <= drain ? FS_IDLE : FS_CALC_C;
        end

        // Job size and request
        FS_CALC_C: begin
          if (!enable || drain || job_size == {QCNT_W{1'b0}}) begin
            fstate_reg <= FS_IDLE;
          end else begin
            fstate_reg         <= FS_REQ;
            req_valid_reg      <= 1'b1;
            req_addr_reg       <= {addr_hi_reg, addr_lo_reg};
            req_beats_reg      <= (job_size + {3'd0, fetch_index_reg[0]} + 1'b1) >> 1;
            alloc_reg          <= alloc_reg - alloc_drop + job_size;
            job_left_reg       <= job_size;
            job_skip_reg       <= fetch_index_reg[0];
            job_beat_index_reg <= {fetch_index_reg[RING_IDX_W-1:1], 1'b0};
            job_next_reg       <= fetch_index_reg;
            if (job_wraps) begin
              fetch_index_reg <= {RING_IDX_W{1'b0}};
            end else begin
              fetch_index_reg <= fetch_index_reg + {{(RING_IDX_W - QCNT_W) {1'b0}}, job_size};
            end
          end
        end

        // Requests are withdrawn only while drain is high
        FS_REQ: begin
          if (drain) begin
            req_valid_reg <= 1'b0;
            fstate_reg    <= FS_IDLE;
          end else if (dfetch_req_ready) begin
            req_valid_reg <= 1'b0;
            fstate_reg    <= FS_WAIT;
          end
        end

        FS_WAIT: begin
          if (fetch_err) begin
            err_seen_reg <= 1'b1;
          end
          if (!err_seen_reg || desc_valid) begin
            err_quiet_reg <= 2'd0;
          end else if (err_quiet_reg != 2'd3) begin
            err_quiet_reg <= err_quiet_reg + 2'd1;
          end
          if (drain) begin
            fstate_reg <= FS_IDLE;
          end else if (err_take) begin
            halt_reg   <= 1'b1;
            fstate_reg <= FS_IDLE;
          end else if (beat_take) begin
            job_left_reg       <= job_left_reg - beat_count;
            job_skip_reg       <= 1'b0;
            job_beat_index_reg <= job_beat_index_reg + {{(RING_IDX_W - 2) {1'b0}}, 2'd2};
            job_next_reg       <= job_next_reg + {{(RING_IDX_W - QCNT_W) {1'b0}}, beat_count};
            if (job_last_beat) begin
              fstate_reg <= FS_IDLE;
            end
          end
        end

        default: fstate_reg <= FS_IDLE;
      endcase
    end
  end

  assign dfetch_req_valid = req_valid_reg;
  assign dfetch_req_addr  = req_addr_reg;
  assign dfetch_req_beats = {{(JOB_BEATS_W - QCNT_W) {1'b0}}, req_beats_reg};
  assign desc_ready       = 1'b1;

  // ==========================================================================
  // Decode
  // ==========================================================================

  // First stage: field checks of both halves of a beat
  reg [                1:0] d1_valid_reg;
  reg [   2*RING_IDX_W-1:0] d1_index_reg;
  reg [       2*KIND_W-1:0] d1_kind_reg;
  reg [2*ENTRY_FLAGS_W-1:0] d1_flags_reg;
  reg [   2*DESC_ARG_W-1:0] d1_arg_reg;
  reg [ 2*DESC_COUNT_W-1:0] d1_count_reg;
  reg [    2*ADDR_HI_W-1:0] d1_addr_reg;
  reg [2*DESC_NPAIRS_W-1:0] d1_npairs_reg;
  reg [    2*ADDR_HI_W-1:0] d1_idx_addr_reg;
  reg [    2*CELL_HI_W-1:0] d1_cell_hi_reg;
  reg [      2*CAUSE_W-1:0] d1_cause_reg;
  reg [      2*WORDS_W-1:0] d1_words_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_decode
      wire [DESC_W-1:0] desc = desc_data[lane*DESC_W+:DESC_W];
      wire [DESC_OPCODE_W-1:0] opcode = desc[DESC_OPCODE_LSB+:DESC_OPCODE_W];
      wire [DESC_ARG_W-1:0] arg = desc[DESC_ARG_LSB+:DESC_ARG_W];
      wire [DESC_COUNT_W-1:0] count = desc[DESC_COUNT_LSB+:DESC_COUNT_W];
      wire [ADDR_W-1:0] addr = desc[DESC_ADDR_LSB+:ADDR_W];
      wire [DESC_NPAIRS_W-1:0] npairs = desc[DESC_NPAIRS_LSB+:DESC_NPAIRS_W];
      wire [ADDR_W-1:0] idx_addr = desc[DESC_INDEX_LSB+:ADDR_W];
      wire [CELL_HI_W-1:0] cell_hi = desc[CELL_HI_LSB+:CELL_HI_W];
      wire option = desc[DESC_EXCL_BIT];

      wire is_atoms = (opcode == OP_LOAD_ATOMS);
      wire is_table = (opcode == OP_LOAD_TABLE);
      wire is_types = (opcode == OP_LOAD_TYPES);
      wire is_run = (opcode == OP_RUN_PAIRS);
      wire is_store = (opcode == OP_STORE_FORCES);
      wire is_fence = (opcode == OP_FENCE);
      wire is_export = (opcode == OP_EXPORT_FORCES);
      wire is_import = (opcode == OP_IMPORT_FORCES);
      wire is_build = (opcode == OP_BUILD_LIST);
      wire is_spread = (opcode == OP_SPREAD_CHARGES);
      wire is_groups = (opcode == OP_STORE_GROUPS);
      wire known = is_atoms || is_table || is_types || is_run || is_store || is_fence ||
          is_export || is_import || is_build || is_spread || is_groups;

      // A run of the built list names no list of its own
      wire built_fields = is_run && option && ((|count) || (|addr) || (|npairs));

      // Bits reserved for every opcode, then fields the opcode does not use.
      // The npairs field carries first for an export or a spread and the low
      // half of the cell table address for a list build, whose exclusion
      // table address sits in the index field. A spread has no address, so
      // a set address bit is a reserved bit, which outranks MISALIGNED.
      wire reserved_common = (|desc[15:DESC_GROUPS_BIT+1]) || (|desc[31:23]);
      wire reserved = reserved_common || built_fields ||
          (option && !(is_run || is_build)) ||
          (desc[DESC_GROUPS_BIT] && !is_run) ||
          ((|cell_hi) && !is_build) ||
          (desc[DESC_IRQ_BIT] && !is_fence) ||
          (desc[DESC_CLEAR_BIT] && !(is_store || is_export || is_groups)) ||
          ((desc[DESC_ENERGY_BIT] || desc[DESC_VIRIAL_BIT]) && !is_run) ||
          ((|arg) && !(is_table || is_types)) ||
          ((|count) && !(is_atoms || is_run || is_export || is_import || is_build || is_spread)) ||
          ((|addr) && (is_fence || is_spread)) ||
          ((|npairs) && !(is_run || is_export || is_build || is_spread)) ||
          ((|idx_addr) && !(is_import || (is_build && option)));
      wire misaligned = (!is_fence && (|addr[BEAT_BYTES_LOG2-1:0])) ||
          (is_import && (|idx_addr[BEAT_BYTES_LOG2-1:0])) ||
          (is_build && (|npairs[BEAT_BYTES_LOG2-1:0])) ||
          (is_build && option && (|idx_addr[BEAT_BYTES_LOG2-1:0]));
      wire atoms_over = (count > MAX_ATOMS) || (count == 0);
      wire slot_over = (arg >= SLOTS);
      wire types_over = (arg > TYPES_MAX) || (arg == 0);
      wire import_over = (count > IMPORT_COUNT_MAX) || (count == 0);
      wire out_of_range = (is_atoms && atoms_over) || (is_table && slot_over) ||
          (is_types && types_over) || (is_export && count == 0) || (is_import && import_over);

      wire [CAUSE_W-1:0] cause = !known ? CAUSE_BAD_OPCODE :
          reserved ? CAUSE_RESERVED :
          misaligned ? CAUSE_MISALIGNED :
          out_of_range ? CAUSE_RANGE : CAUSE_NONE;

      wire take = beat_take && ((lane == 0) ? lane0_valid : lane1_valid);
      wire inject = (lane == 0) && err_take;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          d1_valid_reg[lane] <= 1'b0;
        end else begin
          d1_valid_reg[lane] <= take || inject;
        end
      end

      always @(posedge clk) begin
        if (take || inject) begin
          d1_index_reg[lane*RING_IDX_W+:RING_IDX_W] <=
              inject ? job_next_reg : {job_beat_index_reg[RING_IDX_W-1:1], lane == 1};
          d1_kind_reg[lane*KIND_W+:KIND_W] <= opcode[KIND_W-1:0];
          d1_flags_reg[lane*ENTRY_FLAGS_W+:ENTRY_FLAGS_W] <= desc[DESC_GROUPS_BIT:DESC_IRQ_BIT];
          d1_arg_reg[lane*DESC_ARG_W+:DESC_ARG_W] <= arg;
          d1_count_reg[lane*DESC_COUNT_W+:DESC_COUNT_W] <= count;
          d1_addr_reg[lane*ADDR_HI_W+:ADDR_HI_W] <= addr[ADDR_W-1:BEAT_BYTES_LOG2];
          d1_npairs_reg[lane*DESC_NPAIRS_W+:DESC_NPAIRS_W] <= npairs;
          d1_idx_addr_reg[lane*ADDR_HI_W+:ADDR_HI_W] <= idx_addr[ADDR_W-1:BEAT_BYTES_LOG2];
          d1_cell_hi_reg[lane*CELL_HI_W+:CELL_HI_W] <= cell_hi;
          d1_cause_reg[lane*CAUSE_W+:CAUSE_W] <= inject ? CAUSE_AXI_READ : cause;
          d1_words_reg[lane*WORDS_W+:WORDS_W] <= {1'b0, count, 1'b0} + {2'b00, npairs};
        end
      end
    end
  endgenerate

  // Second stage: list length in beats, 2 count + npairs words of 16 bits.
  // A list longer than one job can carry is out of range.
  reg     [   2*ENTRY_W-1:0] push_entry;

  integer                    k;
  reg     [     WORDS_W-1:0] words;
  reg     [LIST_BEATS_W-1:0] beats;
  reg                        beats_over;
  reg     [     CAUSE_W-1:0] cause2;

  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      words = d1_words_reg[k*WORDS_W+:WORDS_W];
      beats = words[LIST_BEATS_W+4:5] + {{(LIST_BEATS_W - 1) {1'b0}}, |words[4:0]};
      beats_over = (|words[WORDS_W-1:LIST_BEATS_W+5]) ||
          ((&words[LIST_BEATS_W+4:5]) && (|words[4:0]));
      cause2 = d1_cause_reg[k*CAUSE_W+:CAUSE_W];
      if (cause2 == CAUSE_NONE && d1_kind_reg[k*KIND_W+:KIND_W] == OP_RUN_PAIRS[KIND_W-1:0] &&
          beats_over) begin
        cause2 = CAUSE_RANGE;
      end
      push_entry[k*ENTRY_W+:ENTRY_W] = {
        d1_cell_hi_reg[k*CELL_HI_W+:CELL_HI_W],
        d1_idx_addr_reg[k*ADDR_HI_W+:ADDR_HI_W],
        d1_index_reg[k*RING_IDX_W+:RING_IDX_W],
        cause2,
        beats,
        d1_npairs_reg[k*DESC_NPAIRS_W+:DESC_NPAIRS_W],
        d1_addr_reg[k*ADDR_HI_W+:ADDR_HI_W],
        d1_count_reg[k*DESC_COUNT_W+:DESC_COUNT_W],
        d1_arg_reg[k*DESC_ARG_W+:DESC_ARG_W],
        d1_flags_reg[k*ENTRY_FLAGS_W+:ENTRY_FLAGS_W],
        d1_kind_reg[k*KIND_W+:KIND_W]
      };
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  reg [ENTRY_W-1:0] entry_reg[0:QDEPTH-1];
  reg [QPTR_W-1:0] rd_ptr_reg;
  reg [QPTR_W-1:0] wr_ptr_reg;
  reg [QCNT_W-1:0] count_reg;

  wire push0 = d1_valid_reg[0] || d1_valid_reg[1];
  wire push1 = d1_valid_reg[0] && d1_valid_reg[1];
  wire [ENTRY_W-1:0] first_entry = d1_valid_reg[0] ? push_entry[0+:ENTRY_W] :
      push_entry[ENTRY_W+:ENTRY_W];
  wire [QPTR_W-1:0] mark_ptr = rd_ptr_reg + mark_offset;
  wire [QCNT_W-1:0] push_count = {{(QCNT_W - 1) {1'b0}}, push0} + {{(QCNT_W - 1) {1'b0}}, push1};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_ptr_reg <= {QPTR_W{1'b0}};
      wr_ptr_reg <= {QPTR_W{1'b0}};
      count_reg  <= {QCNT_W{1'b0}};
    end else begin
      rd_ptr_reg <= rd_ptr_reg + {{(QPTR_W - 1) {1'b0}}, pop_take};
      wr_ptr_reg <= wr_ptr_reg + push_count[QPTR_W-1:0];
      count_reg  <= count_reg + push_count - alloc_drop;
    end
  end

  // A mark turns an entry into an error entry, keeping an earlier cause
  always @(posedge clk) begin
    if (push0) begin
      entry_reg[wr_ptr_reg] <= first_entry;
    end
    if (push1) begin
      entry_reg[wr_ptr_reg+1'b1] <= push_entry[ENTRY_W+:ENTRY_W];
    end
    if (mark_valid && entry_reg[mark_ptr][E_CAUSE_LSB+:CAUSE_W] == CAUSE_NONE) begin
      entry_reg[mark_ptr][E_CAUSE_LSB+:CAUSE_W] <= CAUSE_AXI_READ;
    end
  end

  wire [ENTRY_W-1:0] head = entry_reg[rd_ptr_reg];
  wire [ QPTR_W-1:0] cursor_ptr = rd_ptr_reg + list_offset[QPTR_W-1:0];

  assign queue_count = count_reg;
  assign head_kind = head[E_KIND_LSB+:KIND_W];
  assign head_irq = head[E_IRQ_BIT];
  assign head_clear = head[E_CLEAR_BIT];
  assign head_energy = head[E_ENERGY_BIT];
  assign head_virial = head[E_VIRIAL_BIT];
  assign head_option = head[E_OPTION_BIT];
  assign head_groups = head[E_GROUPS_BIT];
  assign head_arg = head[E_ARG_LSB+:DESC_ARG_W];
  assign head_count = head[E_COUNT_LSB+:DESC_COUNT_W];
  assign head_addr = {head[E_ADDR_LSB+:ADDR_HI_W], {BEAT_BYTES_LOG2{1'b0}}};
  assign head_npairs = head[E_NPAIRS_LSB+:DESC_NPAIRS_W];
  assign head_cause = head[E_CAUSE_LSB+:CAUSE_W];
  assign head_index = head[E_INDEX_LSB+:RING_IDX_W];
  assign head_idx_addr = {head[E_IDX_ADDR_LSB+:ADDR_HI_W], {BEAT_BYTES_LOG2{1'b0}}};
  assign head_cell_addr = {
    head[E_CELL_HI_LSB+:CELL_HI_W],
    head[E_NPAIRS_LSB+BEAT_BYTES_LOG2+:DESC_NPAIRS_W-BEAT_BYTES_LOG2],
    {BEAT_BYTES_LOG2{1'b0}}
  };
  assign list_kind = entry_reg[cursor_ptr][E_KIND_LSB+:KIND_W];
  assign list_cause = entry_reg[cursor_ptr][E_CAUSE_LSB+:CAUSE_W];
  assign list_option = entry_reg[cursor_ptr][E_OPTION_BIT];
  assign list_addr = {entry_reg[cursor_ptr][E_ADDR_LSB+:ADDR_HI_W], {BEAT_BYTES_LOG2{1'b0}}};
  assign list_beats = entry_reg[cursor_ptr][E_BEATS_LSB+:LIST_BEATS_W];

endmodule
