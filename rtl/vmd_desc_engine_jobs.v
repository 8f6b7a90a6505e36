// ============================================================================
// vmd_desc_engine_jobs.v : load and store jobs, load-valid flags
// ============================================================================

module vmd_desc_engine_jobs (
    clk,
    rst_n,
    drain,
    drain_end,
    clear_all,
    start,
    head_kind,
    head_clear,
    head_arg,
    head_count,
    head_addr,
    head_first,
    head_idx_addr,
    head_cell_addr,
    head_excl,
    needed_slots,
    aload_req_valid,
    aload_req_ready,
    aload_req_addr,
    aload_req_count,
    aload_done,
    tload_req_valid,
    tload_req_ready,
    tload_req_addr,
    tload_req_slot,
    tload_done,
    yload_req_valid,
    yload_req_ready,
    yload_req_addr,
    yload_req_ntypes,
    yload_done,
    store_req_valid,
    store_req_ready,
    store_req_addr,
    store_req_beats,
    store_done,
    store_start,
    store_first,
    store_count,
    store_clear,
    store_trailer,
    store_busy,
    reduce_collect,
    reduce_clear,
    reduce_busy,
    imp_start,
    imp_count,
    imp_rec_addr,
    imp_idx_addr,
    imp_done,
    lb_start,
    lb_list_addr,
    lb_capacity,
    lb_cell_addr,
    lb_excl_addr,
    lb_excl,
    lb_done,
    write_err,
    lb_nlists,
    lb_npairs,
    scatter_idle,
    cursor_hold,
    import_active,
    load_active,
    job_done,
    atoms_loaded,
    run_not_loaded,
    ntypes,
    loaded,
    atom_count,
    list_built,
    built_addr,
    built_nlists,
    built_npairs,
    built_beats,
    groups_start,
    groups_clear,
    groups_abort,
    groups_busy
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes, codes and states
  // ==========================================================================

  localparam KIND_W = 4;
  localparam GUARD_W = 2;
  localparam LOADED_W = 23;

  localparam [KIND_W-1:0] KIND_ATOMS = OP_LOAD_ATOMS[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_TABLE = OP_LOAD_TABLE[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_TYPES = OP_LOAD_TYPES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_STORE = OP_STORE_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_EXPORT = OP_EXPORT_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_IMPORT = OP_IMPORT_FORCES[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_BUILD = OP_BUILD_LIST[KIND_W-1:0];
  localparam [KIND_W-1:0] KIND_GROUPS = OP_STORE_GROUPS[KIND_W-1:0];
  localparam WORDS_W = DESC_COUNT_W + 2;

  // The scheduler reports idle once PIPE_LAT has passed since its last
  // issue, so only a group path longer than the force path waits on top.
  localparam GROUP_PATH_LAT = (GROUP_LAT > PIPE_LAT) ? GROUP_LAT : PIPE_LAT;
  localparam GROUP_WAIT = GROUP_PATH_LAT - PIPE_LAT;
  localparam WAIT_W = 6;
  localparam [WAIT_W-1:0] GROUP_WAIT_LOAD = GROUP_WAIT;
  localparam [JOB_BEATS_W-1:0] GROUP_JOB_BEATS = GROUP_BEATS;

  localparam JS_IDLE = 3'd0;
  localparam JS_LOAD_REQ = 3'd1;
  localparam JS_LOAD_WAIT = 3'd2;
  localparam JS_COLLECT = 3'd3;
  localparam JS_STORE_REQ = 3'd4;
  localparam JS_STORE_WAIT = 3'd5;
  localparam JS_IMPORT = 3'd6;
  localparam JS_BUILD = 3'd7;

  // Steps of a list build after the builder is done
  localparam BS_WAIT = 2'd0;
  localparam BS_WORDS = 2'd1;
  localparam BS_BEATS = 2'd2;
  localparam BS_DONE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire drain_end;
  input wire clear_all;

  // Descriptor at the queue head
  input wire start;
  input wire [KIND_W-1:0] head_kind;
  input wire head_clear;
  input wire [DESC_ARG_W-1:0] head_arg;
  input wire [DESC_COUNT_W-1:0] head_count;
  input wire [ADDR_W-1:0] head_addr;
  input wire [ATOM_W-1:0] head_first;
  input wire [ADDR_W-1:0] head_idx_addr;
  input wire [ADDR_W-1:0] head_cell_addr;
  input wire head_excl;
  input wire [SLOTS-1:0] needed_slots;

  output wire aload_req_valid;
  input wire aload_req_ready;
  output wire [ADDR_W-1:0] aload_req_addr;
  output wire [ATOM_CNT_W-1:0] aload_req_count;
  input wire aload_done;
  output wire tload_req_valid;
  input wire tload_req_ready;
  output wire [ADDR_W-1:0] tload_req_addr;
  output wire [SLOT_W-1:0] tload_req_slot;
  input wire tload_done;
  output wire yload_req_valid;
  input wire yload_req_ready;
  output wire [ADDR_W-1:0] yload_req_addr;
  output wire [NTYPES_W-1:0] yload_req_ntypes;
  input wire yload_done;
  output wire store_req_valid;
  input wire store_req_ready;
  output wire [ADDR_W-1:0] store_req_addr;
  output wire [JOB_BEATS_W-1:0] store_req_beats;
  input wire store_done;

  output wire store_start;
  output wire [ATOM_W-1:0] store_first;
  output wire [ATOM_CNT_W-1:0] store_count;
  output wire store_clear;
  output wire store_trailer;
  input wire store_busy;
  output wire reduce_collect;
  output wire reduce_clear;
  input wire reduce_busy;

  output wire imp_start;
  output wire [IMPORT_COUNT_W-1:0] imp_count;
  output wire [ADDR_W-1:0] imp_rec_addr;
  output wire [ADDR_W-1:0] imp_idx_addr;
  input wire imp_done;

  output wire lb_start;
  output wire [ADDR_W-1:0] lb_list_addr;
  output wire [DESC_COUNT_W-1:0] lb_capacity;
  output wire [ADDR_W-1:0] lb_cell_addr;
  output wire [ADDR_W-1:0] lb_excl_addr;
  output wire lb_excl;
  input wire lb_done;
  input wire write_err;
  input wire [DESC_COUNT_W-1:0] lb_nlists;
  input wire [DESC_NPAIRS_W-1:0] lb_npairs;
  input wire scatter_idle;

  output wire cursor_hold;
  output wire import_active;
  output wire load_active;
  output wire job_done;
  output wire atoms_loaded;
  output wire run_not_loaded;
  output wire [NTYPES_W-1:0] ntypes;
  output wire [LOADED_W-1:0] loaded;
  output wire [ATOM_CNT_W-1:0] atom_count;
  output wire list_built;
  output wire [ADDR_W-1:0] built_addr;
  output wire [DESC_COUNT_W-1:0] built_nlists;
  output wire [DESC_NPAIRS_W-1:0] built_npairs;
  output wire [JOB_BEATS_W-1:0] built_beats;

  output wire groups_start;
  output wire groups_clear;
  output wire groups_abort;
  input wire groups_busy;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  reg [2:0] jstate_reg;
  reg [GUARD_W-1:0] guard_reg;

  // Load state
  reg atoms_loaded_reg;
  reg types_loaded_reg;
  reg [NTYPES_W-1:0] ntypes_reg;
  reg [SLOTS-1:0] slots_loaded_reg;
  reg [ATOM_CNT_W-1:0] atom_count_reg;
  reg load_active_reg;
  reg [KIND_W-1:0] load_kind_reg;
  reg [SLOT_W-1:0] load_slot_reg;
  reg [NTYPES_W-1:0] load_ntypes_reg;
  reg load_done_reg;
  reg load_valid_reg;
  reg [ADDR_W-1:0] load_addr_reg;

  // Store job
  reg store_valid_reg;
  reg [ADDR_W-1:0] store_addr_reg;
  reg [JOB_BEATS_W-1:0] store_beats_reg;
  reg [ATOM_W-1:0] store_first_reg;
  reg [ATOM_CNT_W-1:0] store_count_reg;
  reg store_clear_reg;
  reg store_trailer_reg;
  reg store_done_reg;
  reg store_start_reg;
  reg collect_reg;
  reg reduce_clear_reg;

  // Group read-out
  reg groups_job_reg;
  reg [WAIT_W-1:0] group_wait_reg;
  reg groups_start_reg;
  reg groups_clear_reg;
  reg groups_abort_reg;

  // Import job
  reg imp_start_reg;
  reg [IMPORT_COUNT_W-1:0] imp_count_reg;
  reg [ADDR_W-1:0] imp_rec_addr_reg;
  reg [ADDR_W-1:0] imp_idx_addr_reg;
  reg imp_done_reg;

  // List build job and the built list
  reg lb_start_reg;
  reg [ADDR_W-1:0] lb_list_addr_reg;
  reg [DESC_COUNT_W-1:0] lb_capacity_reg;
  reg [ADDR_W-1:0] lb_cell_addr_reg;
  reg [ADDR_W-1:0] lb_excl_addr_reg;
  reg lb_excl_reg;
  reg [1:0] build_step_reg;
  reg list_built_reg;
  reg build_fail_reg;
  reg [ADDR_W-1:0] built_addr_reg;
  reg [DESC_COUNT_W-1:0] built_nlists_reg;
  reg [DESC_NPAIRS_W-1:0] built_npairs_reg;
  // A built list holds at most 3 x MAX_ATOMS^2 / 2 words, below 2^29, so
  // the top bits of its length are never set.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WORDS_W-1:0] built_words_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [JOB_BEATS_W-1:0] built_beats_reg;

  wire build_stop = drain || write_err || build_fail_reg;

  wire is_load = (head_kind == KIND_ATOMS) || (head_kind == KIND_TABLE) ||
      (head_kind == KIND_TYPES);
  wire load_taken = aload_req_ready && load_kind_reg == KIND_ATOMS ||
      tload_req_ready && load_kind_reg == KIND_TABLE ||
      yload_req_ready && load_kind_reg == KIND_TYPES;

  // The sequence holds while draining, and the drain end drops the job. An
  // import is done once its last add has left the scatter unit.
  wire readout_busy = groups_job_reg ? groups_busy : store_busy;

  assign job_done = !drain && ((jstate_reg == JS_LOAD_WAIT && load_done_reg) ||
      (jstate_reg == JS_STORE_WAIT && store_done_reg && !readout_busy) ||
      (jstate_reg == JS_IMPORT && imp_done_reg && scatter_idle) ||
      (jstate_reg == JS_BUILD && build_step_reg == BS_DONE));

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      jstate_reg        <= JS_IDLE;
      guard_reg         <= {GUARD_W{1'b0}};
      atoms_loaded_reg  <= 1'b0;
      types_loaded_reg  <= 1'b0;
      ntypes_reg        <= {NTYPES_W{1'b0}};
      slots_loaded_reg  <= {SLOTS{1'b0}};
      atom_count_reg    <= {ATOM_CNT_W{1'b0}};
      load_active_reg   <= 1'b0;
      load_kind_reg     <= {KIND_W{1'b0}};
      load_slot_reg     <= {SLOT_W{1'b0}};
      load_ntypes_reg   <= {NTYPES_W{1'b0}};
      load_done_reg     <= 1'b0;
      load_valid_reg    <= 1'b0;
      store_valid_reg   <= 1'b0;
      store_first_reg   <= {ATOM_W{1'b0}};
      store_count_reg   <= {ATOM_CNT_W{1'b0}};
      store_clear_reg   <= 1'b0;
      store_trailer_reg <= 1'b0;
      store_done_reg    <= 1'b0;
      store_start_reg   <= 1'b0;
      collect_reg       <= 1'b0;
      reduce_clear_reg  <= 1'b0;
      groups_job_reg    <= 1'b0;
      group_wait_reg    <= {WAIT_W{1'b0}};
      groups_start_reg  <= 1'b0;
      groups_clear_reg  <= 1'b0;
      groups_abort_reg  <= 1'b0;
      imp_start_reg     <= 1'b0;
      imp_done_reg      <= 1'b0;
      lb_start_reg      <= 1'b0;
      lb_excl_reg       <= 1'b0;
      build_step_reg    <= BS_WAIT;
      build_fail_reg    <= 1'b0;
      list_built_reg    <= 1'b0;
      built_nlists_reg  <= {DESC_COUNT_W{1'b0}};
      built_npairs_reg  <= {DESC_NPAIRS_W{1'b0}};
    end else begin
      store_start_reg <= 1'b0;
      collect_reg <= 1'b0;
      imp_start_reg <= 1'b0;
      lb_start_reg <= 1'b0;
      groups_start_reg <= 1'b0;
      // A STORE_GROUPS leaves the store flags of the STORE_FORCES before it
      // in place, so its end must not clear the totals and partials.
      reduce_clear_reg <= clear_all || (job_done && jstate_reg == JS_STORE_WAIT &&
          !groups_job_reg && store_clear_reg && store_trailer_reg);
      groups_abort_reg <= clear_all;
      guard_reg <= (guard_reg != {GUARD_W{1'b0}}) ? guard_reg - 1'b1 : guard_reg;
      group_wait_reg <= (group_wait_reg != {WAIT_W{1'b0}}) ? group_wait_reg - 1'b1 : group_wait_reg;

      // Load completion, also while draining
      if (load_active_reg) begin
        if (load_kind_reg == KIND_ATOMS && aload_done) begin
          atoms_loaded_reg <= 1'b1;
          load_done_reg    <= 1'b1;
          load_active_reg  <= 1'b0;
        end
        if (load_kind_reg == KIND_TABLE && tload_done) begin
          slots_loaded_reg[load_slot_reg] <= 1'b1;
          load_done_reg                   <= 1'b1;
          load_active_reg                 <= 1'b0;
        end
        if (load_kind_reg == KIND_TYPES && yload_done) begin
          types_loaded_reg <= 1'b1;
          ntypes_reg       <= load_ntypes_reg;
          load_done_reg    <= 1'b1;
          load_active_reg  <= 1'b0;
        end
      end
      if (store_done) begin
        store_done_reg <= 1'b1;
      end
      if (imp_done) begin
        imp_done_reg <= 1'b1;
      end

      // A load or store starts with the descriptor taken from the head
      if (start && is_load) begin
        load_valid_reg  <= 1'b1;
        load_addr_reg   <= head_addr;
        load_active_reg <= 1'b1;
        load_done_reg   <= 1'b0;
        load_kind_reg   <= head_kind;
        load_slot_reg   <= head_arg[SLOT_W-1:0];
        load_ntypes_reg <= head_arg[NTYPES_W-1:0];
        if (head_kind == KIND_ATOMS) begin
          atoms_loaded_reg <= 1'b0;
          atom_count_reg   <= head_count[ATOM_CNT_W-1:0];
        end else if (head_kind == KIND_TABLE) begin
          slots_loaded_reg[head_arg[SLOT_W-1:0]] <= 1'b0;
        end else begin
          types_loaded_reg <= 1'b0;
        end
        jstate_reg <= JS_LOAD_REQ;
      end
      if (start && head_kind == KIND_STORE) begin
        store_addr_reg <= head_addr;
        store_first_reg <= {ATOM_W{1'b0}};
        store_count_reg <= atom_count_reg;
        store_clear_reg <= head_clear;
        store_trailer_reg <= 1'b1;
        store_beats_reg <= {{(JOB_BEATS_W - ATOM_CNT_W) {1'b0}}, (atom_count_reg + 1'b1) >> 1} +
            {{(JOB_BEATS_W - 1) {1'b0}}, 1'b1};
        collect_reg <= 1'b1;
        guard_reg <= 2'd2;
        store_done_reg <= 1'b0;
        groups_job_reg <= 1'b0;
        jstate_reg <= JS_COLLECT;
      end

      // The group sums go out through the store write job, from the
      // reduction unit instead of the scatter unit
      if (start && head_kind == KIND_GROUPS) begin
        store_addr_reg <= head_addr;
        store_beats_reg <= GROUP_JOB_BEATS;
        groups_clear_reg <= head_clear;
        group_wait_reg <= GROUP_WAIT_LOAD;
        guard_reg <= {GUARD_W{1'b0}};
        store_done_reg <= 1'b0;
        groups_job_reg <= 1'b1;
        jstate_reg <= JS_COLLECT;
      end

      // An export reads a range of records with no trailer, and it collects
      // and clears no energy or virial, so it passes the collect wait at once.
      if (start && head_kind == KIND_EXPORT) begin
        store_addr_reg <= head_addr;
        store_first_reg <= head_first;
        store_count_reg <= head_count[ATOM_CNT_W-1:0];
        store_clear_reg <= head_clear;
        store_trailer_reg <= 1'b0;
        store_beats_reg <= {
          {(JOB_BEATS_W - ATOM_CNT_W) {1'b0}}, (head_count[ATOM_CNT_W-1:0] + 1'b1) >> 1
        };
        guard_reg <= {GUARD_W{1'b0}};
        store_done_reg <= 1'b0;
        groups_job_reg <= 1'b0;
        jstate_reg <= JS_COLLECT;
      end

      if (start && head_kind == KIND_IMPORT) begin
        imp_start_reg    <= 1'b1;
        imp_count_reg    <= head_count[IMPORT_COUNT_W-1:0];
        imp_rec_addr_reg <= head_addr;
        imp_idx_addr_reg <= head_idx_addr;
        imp_done_reg     <= 1'b0;
        jstate_reg       <= JS_IMPORT;
      end

      // The built list is gone once a build is taken
      if (start && head_kind == KIND_BUILD) begin
        lb_start_reg     <= 1'b1;
        lb_list_addr_reg <= head_addr;
        lb_capacity_reg  <= head_count;
        lb_cell_addr_reg <= head_cell_addr;
        lb_excl_addr_reg <= head_idx_addr;
        lb_excl_reg      <= head_excl;
        list_built_reg   <= 1'b0;
        build_fail_reg   <= 1'b0;
        build_step_reg   <= BS_WAIT;
        jstate_reg       <= JS_BUILD;
      end

      // Build completion. A write error or a drain that comes before the list
      // is recorded stops it for good, because the packer's done and the
      // registered write error can meet in one cycle. The read length is
      // ready before the job ends, so a run of the built list never sees it
      // half updated.
      if (jstate_reg == JS_BUILD) begin
        if (build_stop) begin
          build_fail_reg <= 1'b1;
        end
        case (build_step_reg)
          BS_WAIT: begin
            if (lb_done && !build_stop) begin
              built_addr_reg   <= lb_list_addr_reg;
              built_nlists_reg <= lb_nlists;
              built_npairs_reg <= lb_npairs;
              build_step_reg   <= BS_WORDS;
            end
          end
          BS_WORDS: begin
            if (!build_stop) begin
              built_words_reg <= {1'b0, built_nlists_reg, 1'b0} + {2'b00, built_npairs_reg};
              build_step_reg  <= BS_BEATS;
            end
          end
          BS_BEATS: begin
            if (!build_stop) begin
              built_beats_reg <= built_words_reg[JOB_BEATS_W+4:5] +
                  {{(JOB_BEATS_W - 1) {1'b0}}, |built_words_reg[4:0]};
              list_built_reg <= 1'b1;
              build_step_reg <= BS_DONE;
            end
          end
          default: begin
          end
        endcase
      end

      if (!drain) begin
        case (jstate_reg)
          JS_LOAD_REQ: begin
            if (load_taken) begin
              load_valid_reg <= 1'b0;
              jstate_reg     <= JS_LOAD_WAIT;
            end
          end

          JS_COLLECT: begin
            if (groups_job_reg) begin
              if (group_wait_reg == {WAIT_W{1'b0}}) begin
                groups_start_reg <= 1'b1;
                store_valid_reg  <= 1'b1;
                jstate_reg       <= JS_STORE_REQ;
              end
            end else if (guard_reg == {GUARD_W{1'b0}} && !reduce_busy) begin
              store_start_reg <= 1'b1;
              store_valid_reg <= 1'b1;
              jstate_reg      <= JS_STORE_REQ;
            end
          end

          JS_STORE_REQ: begin
            if (store_req_ready) begin
              store_valid_reg <= 1'b0;
              jstate_reg      <= JS_STORE_WAIT;
            end
          end

          default: begin
            if (job_done) begin
              jstate_reg <= JS_IDLE;
            end
          end
        endcase
      end

      // Requests are withdrawn while draining
      if (drain) begin
        load_valid_reg  <= 1'b0;
        store_valid_reg <= 1'b0;
      end
      if (drain_end) begin
        load_active_reg <= 1'b0;
        jstate_reg      <= JS_IDLE;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign aload_req_valid = load_valid_reg && (load_kind_reg == KIND_ATOMS);
  assign aload_req_addr = load_addr_reg;
  assign aload_req_count = atom_count_reg;
  assign tload_req_valid = load_valid_reg && (load_kind_reg == KIND_TABLE);
  assign tload_req_addr = load_addr_reg;
  assign tload_req_slot = load_slot_reg;
  assign yload_req_valid = load_valid_reg && (load_kind_reg == KIND_TYPES);
  assign yload_req_addr = load_addr_reg;
  assign yload_req_ntypes = load_ntypes_reg;
  assign store_req_valid = store_valid_reg;
  assign store_req_addr = store_addr_reg;
  assign store_req_beats = store_beats_reg;

  assign store_start = store_start_reg;
  assign store_first = store_first_reg;
  assign store_count = store_count_reg;
  assign store_clear = store_clear_reg;
  assign store_trailer = store_trailer_reg;
  assign reduce_collect = collect_reg;
  assign reduce_clear = reduce_clear_reg;

  // Like the other starts, a start met by an abort's drain is dropped
  assign groups_start = groups_start_reg && !drain;
  assign groups_clear = groups_clear_reg;
  assign groups_abort = groups_abort_reg;

  // An abort in the cycle the import is taken must not start the unit
  assign imp_start = imp_start_reg && !drain;
  assign imp_count = imp_count_reg;
  assign imp_rec_addr = imp_rec_addr_reg;
  assign imp_idx_addr = imp_idx_addr_reg;

  assign lb_start = lb_start_reg && !drain;
  assign lb_list_addr = lb_list_addr_reg;
  assign lb_capacity = lb_capacity_reg;
  assign lb_cell_addr = lb_cell_addr_reg;
  assign lb_excl_addr = lb_excl_addr_reg;
  assign lb_excl = lb_excl_reg;

  // List reads wait for loads and imports, which need the read slots, and
  // for a list build, whose list a later run may read
  assign cursor_hold = (jstate_reg == JS_LOAD_REQ) || (jstate_reg == JS_LOAD_WAIT) ||
      (jstate_reg == JS_IMPORT) || (jstate_reg == JS_BUILD);
  assign import_active = (jstate_reg == JS_IMPORT);
  assign load_active = load_active_reg;
  assign atoms_loaded = atoms_loaded_reg;
  assign run_not_loaded = !atoms_loaded_reg || !types_loaded_reg ||
      (|(needed_slots & ~slots_loaded_reg));
  assign ntypes = ntypes_reg;
  assign loaded = {
    types_loaded_reg ? ntypes_reg : {NTYPES_W{1'b0}},
    slots_loaded_reg,
    5'd0,
    list_built_reg,
    types_loaded_reg,
    atoms_loaded_reg
  };
  assign atom_count = atom_count_reg;
  assign list_built = list_built_reg;
  assign built_addr = built_addr_reg;
  assign built_nlists = built_nlists_reg;
  assign built_npairs = built_npairs_reg;
  assign built_beats = built_beats_reg;

endmodule
