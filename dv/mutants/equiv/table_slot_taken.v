// ============================================================================
// table_slot_taken.v : load and store jobs with the slot read on valid
// ============================================================================

// The DMA takes tload_req_slot only with tload_req_valid, as every job
// request is a valid/ready handshake, so the slot is compared only then.
module table_slot_taken (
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

  localparam KIND_W = 4;
  localparam LOADED_W = 23;

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire drain_end;
  input wire clear_all;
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

  wire [SLOT_W-1:0] slot;

  assign tload_req_slot = slot & {SLOT_W{tload_req_valid}};

  vmd_desc_engine_jobs u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .drain           (drain),
      .drain_end       (drain_end),
      .clear_all       (clear_all),
      .start           (start),
      .head_kind       (head_kind),
      .head_clear      (head_clear),
      .head_arg        (head_arg),
      .head_count      (head_count),
      .head_addr       (head_addr),
      .head_first      (head_first),
      .head_idx_addr   (head_idx_addr),
      .head_cell_addr  (head_cell_addr),
      .head_excl       (head_excl),
      .needed_slots    (needed_slots),
      .aload_req_valid (aload_req_valid),
      .aload_req_ready (aload_req_ready),
      .aload_req_addr  (aload_req_addr),
      .aload_req_count (aload_req_count),
      .aload_done      (aload_done),
      .tload_req_valid (tload_req_valid),
      .tload_req_ready (tload_req_ready),
      .tload_req_addr  (tload_req_addr),
      .tload_req_slot  (slot),
      .tload_done      (tload_done),
      .yload_req_valid (yload_req_valid),
      .yload_req_ready (yload_req_ready),
      .yload_req_addr  (yload_req_addr),
      .yload_req_ntypes(yload_req_ntypes),
      .yload_done      (yload_done),
      .store_req_valid (store_req_valid),
      .store_req_ready (store_req_ready),
      .store_req_addr  (store_req_addr),
      .store_req_beats (store_req_beats),
      .store_done      (store_done),
      .store_start     (store_start),
      .store_first     (store_first),
      .store_count     (store_count),
      .store_clear     (store_clear),
      .store_trailer   (store_trailer),
      .store_busy      (store_busy),
      .reduce_collect  (reduce_collect),
      .reduce_clear    (reduce_clear),
      .reduce_busy     (reduce_busy),
      .imp_start       (imp_start),
      .imp_count       (imp_count),
      .imp_rec_addr    (imp_rec_addr),
      .imp_idx_addr    (imp_idx_addr),
      .imp_done        (imp_done),
      .lb_start        (lb_start),
      .lb_list_addr    (lb_list_addr),
      .lb_capacity     (lb_capacity),
      .lb_cell_addr    (lb_cell_addr),
      .lb_excl_addr    (lb_excl_addr),
      .lb_excl         (lb_excl),
      .lb_done         (lb_done),
      .write_err       (write_err),
      .lb_nlists       (lb_nlists),
      .lb_npairs       (lb_npairs),
      .scatter_idle    (scatter_idle),
      .cursor_hold     (cursor_hold),
      .import_active   (import_active),
      .load_active     (load_active),
      .job_done        (job_done),
      .atoms_loaded    (atoms_loaded),
      .run_not_loaded  (run_not_loaded),
      .ntypes          (ntypes),
      .loaded          (loaded),
      .atom_count      (atom_count),
      .list_built      (list_built),
      .built_addr      (built_addr),
      .built_nlists    (built_nlists),
      .built_npairs    (built_npairs),
      .built_beats     (built_beats),
      .groups_start    (groups_start),
      .groups_clear    (groups_clear),
      .groups_abort    (groups_abort),
      .groups_busy     (groups_busy)
  );

endmodule
