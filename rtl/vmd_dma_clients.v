// ============================================================================
// vmd_dma_clients.v : read client buffers and load unpackers
// ============================================================================

module vmd_dma_clients (
    clk,
    rst_n,
    drain,
    beat_valid,
    beat_client,
    beat_data,
    beat_err,
    client_take,
    load_job_valid,
    load_job_ready,
    load_job_addr,
    load_job_beats,
    desc_valid,
    desc_ready,
    desc_data,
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
    hidx_valid,
    hidx_ready,
    hidx_data,
    hidx_err,
    hrec_valid,
    hrec_ready,
    hrec_data,
    hrec_err,
    brd_valid,
    brd_ready,
    brd_data,
    brd_err,
    clients_idle
);

  `include "vmd_defs.vh"

  // ==========================================================================
  // Local sizes
  // ==========================================================================

  localparam CLIENTS = 8;
  localparam CLIENT_W = 3;
  localparam CLIENT_DESC = 3'd0;
  localparam CLIENT_LIST = 3'd1;
  localparam CLIENT_ATOM = 3'd2;
  localparam CLIENT_TABLE = 3'd3;
  localparam CLIENT_TYPE = 3'd4;
  localparam CLIENT_HIDX = 3'd5;
  localparam CLIENT_HREC = 3'd6;
  localparam CLIENT_BUILD = 3'd7;
  localparam LOADERS = 3;
  localparam LOAD_ATOM = 0;
  localparam LOAD_TABLE = 1;
  localparam LOAD_TYPE = 2;

  // Buffer depths cover the three-cycle loop from landing read to credit
  // return, so the list, import and builder streams run at one beat per
  // cycle and descriptors at half.
  localparam DESC_DEPTH = 2;
  localparam LIST_DEPTH = 3;
  localparam IMPORT_DEPTH = 3;
  localparam BUF_CNT_W = 2;
  localparam IMPORT_BEAT_W = BEAT_W + 1;

  localparam TABLE_BEATS = SEGS / 2;
  localparam TYPES_PER_BEAT = BEAT_W / TYPE_ENTRY_W;
  localparam TYPE_SUB_W = 3;
  localparam TYPE_HOLD_W = 4;
  localparam HOLD_TAKE_MAX = 2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire drain;

  // Beats from the landing RAM
  input wire beat_valid;
  input wire [CLIENT_W-1:0] beat_client;
  input wire [BEAT_W-1:0] beat_data;
  input wire beat_err;
  output wire [CLIENTS-1:0] client_take;

  // Load jobs to the read slots
  output wire [LOADERS-1:0] load_job_valid;
  input wire [LOADERS-1:0] load_job_ready;
  output wire [LOADERS*ADDR_W-1:0] load_job_addr;
  output wire [LOADERS*JOB_BEATS_W-1:0] load_job_beats;

  // Descriptor and list streams
  output wire desc_valid;
  input wire desc_ready;
  output wire [BEAT_W-1:0] desc_data;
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

  // Import index and record streams
  output wire hidx_valid;
  input wire hidx_ready;
  output wire [BEAT_W-1:0] hidx_data;
  output wire hidx_err;
  output wire hrec_valid;
  input wire hrec_ready;
  output wire [BEAT_W-1:0] hrec_data;
  output wire hrec_err;

  // Builder stream
  output wire brd_valid;
  input wire brd_ready;
  output wire [BEAT_W-1:0] brd_data;
  output wire brd_err;

  output wire clients_idle;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  wire                     live = rst_n && !drain;
  // Beats arriving, and taken unless a drain drops them. The take signals
  // read the arrivals without the drain, which stops delivery by itself.
  wire                     arrive_desc = beat_valid && beat_client == CLIENT_DESC;
  wire                     arrive_list = beat_valid && beat_client == CLIENT_LIST;
  wire                     arrive_table = beat_valid && beat_client == CLIENT_TABLE;
  wire                     arrive_type = beat_valid && beat_client == CLIENT_TYPE;
  wire                     arrive_hidx = beat_valid && beat_client == CLIENT_HIDX;
  wire                     arrive_hrec = beat_valid && beat_client == CLIENT_HREC;
  wire                     arrive_brd = beat_valid && beat_client == CLIENT_BUILD;
  wire                     beat_desc = arrive_desc && !drain;
  wire                     beat_list = arrive_list && !drain;
  wire                     beat_atom = beat_valid && beat_client == CLIENT_ATOM && !drain;
  wire                     beat_table = arrive_table && !drain;
  wire                     beat_type = arrive_type && !drain;
  wire                     beat_hidx = arrive_hidx && !drain;
  wire                     beat_hrec = arrive_hrec && !drain;
  wire                     beat_brd = arrive_brd && !drain;

  // Stream buffers
  wire                     desc_buf_valid;
  wire [    BUF_CNT_W-1:0] desc_buf_count;
  wire                     list_buf_valid;
  wire [    BUF_CNT_W-1:0] list_buf_count;
  // Ready for the checker, since the take signals keep room for every beat
  wire                     desc_buf_ready;
  wire                     list_buf_ready;
  wire                     hidx_buf_ready;
  wire                     hrec_buf_ready;
  wire                     brd_buf_ready;

  // Import buffers, data with the response flag on top
  wire                     hidx_buf_valid;
  wire [    BUF_CNT_W-1:0] hidx_buf_count;
  wire [IMPORT_BEAT_W-1:0] hidx_buf_data;
  wire                     hrec_buf_valid;
  wire [    BUF_CNT_W-1:0] hrec_buf_count;
  wire [IMPORT_BEAT_W-1:0] hrec_buf_data;
  wire                     brd_buf_valid;
  wire [    BUF_CNT_W-1:0] brd_buf_count;
  wire [IMPORT_BEAT_W-1:0] brd_buf_data;

  // Atom loader
  reg                      aload_busy_reg;
  reg  [   ATOM_CNT_W-1:0] atom_left_reg;
  reg  [       ATOM_W-1:0] atom_index_reg;
  reg                      atom_valid_reg;
  reg                      atom_last_reg;
  reg  [       ATOM_W-1:0] atom_wr_index_reg;
  reg  [RECS_PER_BEAT-1:0] atom_wr_mask_reg;
  reg  [       BEAT_W-1:0] atom_wr_data_reg;
  reg                      aload_done_reg;
  reg  [RECS_PER_BEAT-1:0] atom_mask;
  wire                     aload_accept;
  wire [ ATOM_CNT_W-1-1:0] atom_beats;

  // Table loader
  reg                      tload_busy_reg;
  reg  [       SLOT_W-1:0] table_slot_reg;
  reg  [    SEG_IDX_W-1:0] table_seg_reg;
  reg  [              1:0] table_hold_reg;
  reg  [       BEAT_W-1:0] table_data_reg;
  reg                      tload_done_reg;
  wire                     tload_accept;
  wire                     table_write;

  // Type loader
  reg                      yload_busy_reg;
  reg  [   TYPE_IDX_W-1:0] type_left_reg;
  reg  [   TYPE_IDX_W-1:0] type_index_reg;
  reg  [  TYPE_HOLD_W-1:0] type_hold_reg;
  reg  [   TYPE_SUB_W-1:0] type_sub_reg;
  reg  [       BEAT_W-1:0] type_data_reg;
  reg                      yload_done_reg;
  wire                     yload_accept;
  wire                     type_write;
  wire [   NTYPES_W+1-1:0] ntypes_plus = {1'b0, yload_req_ntypes} + 1'b1;
  // The pair count is even, and ntypes above 64 is refused by the engine.
  wire [   2*NTYPES_W-1:0] type_pairs = yload_req_ntypes * ntypes_plus;
  wire [   TYPE_IDX_W-1:0] type_entries = type_pairs[TYPE_IDX_W:1];
  wire [ TYPE_IDX_W-2-1:0] type_beats;
  wire [  TYPE_HOLD_W-1:0] type_fill;

  // ==========================================================================
  // Descriptor and list buffers
  // ==========================================================================

  // A beat is taken only when the buffer has room for it and the one in
  // flight, so the landing read never waits on a client ready.
  vmd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DESC_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_desc_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (beat_desc),
      .in_ready (desc_buf_ready),
      .in_data  (beat_data),
      .out_valid(desc_buf_valid),
      .out_ready(desc_ready && live),
      .out_data (desc_data),
      .count    (desc_buf_count)
  );

  vmd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(LIST_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_list_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (beat_list),
      .in_ready (list_buf_ready),
      .in_data  (beat_data),
      .out_valid(list_buf_valid),
      .out_ready(list_ready && live),
      .out_data (list_data),
      .count    (list_buf_count)
  );

  assign desc_valid = desc_buf_valid && live;
  assign list_valid = list_buf_valid && live;

  assign client_take[CLIENT_DESC] =
      ({1'b0, desc_buf_count} + {{BUF_CNT_W{1'b0}}, arrive_desc}) < DESC_DEPTH;
  assign client_take[CLIENT_LIST] =
      ({1'b0, list_buf_count} + {{BUF_CNT_W{1'b0}}, arrive_list}) < LIST_DEPTH;

  // ==========================================================================
  // Import buffers
  // ==========================================================================

  vmd_fifo #(
      .WIDTH(IMPORT_BEAT_W),
      .DEPTH(IMPORT_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_hidx_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (beat_hidx),
      .in_ready (hidx_buf_ready),
      .in_data  ({beat_err, beat_data}),
      .out_valid(hidx_buf_valid),
      .out_ready(hidx_ready && live),
      .out_data (hidx_buf_data),
      .count    (hidx_buf_count)
  );

  vmd_fifo #(
      .WIDTH(IMPORT_BEAT_W),
      .DEPTH(IMPORT_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_hrec_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (beat_hrec),
      .in_ready (hrec_buf_ready),
      .in_data  ({beat_err, beat_data}),
      .out_valid(hrec_buf_valid),
      .out_ready(hrec_ready && live),
      .out_data (hrec_buf_data),
      .count    (hrec_buf_count)
  );

  assign hidx_valid = hidx_buf_valid && live;
  assign hidx_data = hidx_buf_data[BEAT_W-1:0];
  assign hidx_err = hidx_buf_data[BEAT_W];
  assign hrec_valid = hrec_buf_valid && live;
  assign hrec_data = hrec_buf_data[BEAT_W-1:0];
  assign hrec_err = hrec_buf_data[BEAT_W];

  assign client_take[CLIENT_HIDX] =
      ({1'b0, hidx_buf_count} + {{BUF_CNT_W{1'b0}}, arrive_hidx}) < IMPORT_DEPTH;
  assign client_take[CLIENT_HREC] =
      ({1'b0, hrec_buf_count} + {{BUF_CNT_W{1'b0}}, arrive_hrec}) < IMPORT_DEPTH;

  // ==========================================================================
  // Builder buffer
  // ==========================================================================

  vmd_fifo #(
      .WIDTH(IMPORT_BEAT_W),
      .DEPTH(IMPORT_DEPTH),
      .CNT_W(BUF_CNT_W)
  ) u_brd_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (beat_brd),
      .in_ready (brd_buf_ready),
      .in_data  ({beat_err, beat_data}),
      .out_valid(brd_buf_valid),
      .out_ready(brd_ready && live),
      .out_data (brd_buf_data),
      .count    (brd_buf_count)
  );

  assign brd_valid = brd_buf_valid && live;
  assign brd_data = brd_buf_data[BEAT_W-1:0];
  assign brd_err = brd_buf_data[BEAT_W];

  assign client_take[CLIENT_BUILD] =
      ({1'b0, brd_buf_count} + {{BUF_CNT_W{1'b0}}, arrive_brd}) < IMPORT_DEPTH;

  // ==========================================================================
  // Atom loader
  // ==========================================================================

  assign aload_req_ready = rst_n && (drain || (!aload_busy_reg && load_job_ready[LOAD_ATOM]));
  assign aload_accept = aload_req_valid && aload_req_ready && !drain;
  assign atom_beats = {1'b0, aload_req_count[ATOM_CNT_W-1:2]} + |aload_req_count[1:0];
  assign load_job_valid[LOAD_ATOM] = aload_req_valid && !aload_busy_reg && !drain;
  assign load_job_addr[LOAD_ATOM*ADDR_W+:ADDR_W] = aload_req_addr;
  assign load_job_beats[LOAD_ATOM*JOB_BEATS_W+:JOB_BEATS_W] = {
    {(JOB_BEATS_W - ATOM_CNT_W + 1) {1'b0}}, atom_beats
  };

  // The atom store takes a write every cycle.
  assign client_take[CLIENT_ATOM] = 1'b1;

  always @(*) begin
    case (atom_left_reg)
      15'd1:   atom_mask = 4'b0001;
      15'd2:   atom_mask = 4'b0011;
      15'd3:   atom_mask = 4'b0111;
      default: atom_mask = 4'b1111;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aload_busy_reg <= 1'b0;
      atom_valid_reg <= 1'b0;
      aload_done_reg <= 1'b0;
      atom_left_reg  <= {ATOM_CNT_W{1'b0}};
      atom_index_reg <= {ATOM_W{1'b0}};
    end else if (drain) begin
      aload_busy_reg <= 1'b0;
      atom_valid_reg <= 1'b0;
      aload_done_reg <= 1'b0;
    end else begin
      atom_valid_reg <= beat_atom;
      aload_done_reg <= (atom_valid_reg && atom_last_reg) || (aload_accept && aload_req_count == 0);
      if (aload_accept) begin
        aload_busy_reg <= (aload_req_count != 0);
        atom_left_reg  <= aload_req_count;
        atom_index_reg <= {ATOM_W{1'b0}};
      end else if (beat_atom) begin
        atom_left_reg  <= atom_left_reg - RECS_PER_BEAT[ATOM_CNT_W-1:0];
        atom_index_reg <= atom_index_reg + RECS_PER_BEAT[ATOM_W-1:0];
      end else if (atom_valid_reg && atom_last_reg) begin
        aload_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_atom) begin
      atom_last_reg     <= (atom_left_reg <= RECS_PER_BEAT[ATOM_CNT_W-1:0]);
      atom_wr_index_reg <= atom_index_reg;
      atom_wr_mask_reg  <= atom_mask;
      atom_wr_data_reg  <= beat_data;
    end
  end

  assign atom_wr_valid = atom_valid_reg && live;
  assign atom_wr_index = atom_wr_index_reg;
  assign atom_wr_mask = atom_wr_mask_reg;
  assign atom_wr_data = atom_wr_data_reg;
  assign aload_done = aload_done_reg && live;

  // ==========================================================================
  // Table loader
  // ==========================================================================

  assign tload_req_ready = rst_n && (drain || (!tload_busy_reg && load_job_ready[LOAD_TABLE]));
  assign tload_accept = tload_req_valid && tload_req_ready && !drain;
  assign load_job_valid[LOAD_TABLE] = tload_req_valid && !tload_busy_reg && !drain;
  assign load_job_addr[LOAD_TABLE*ADDR_W+:ADDR_W] = tload_req_addr;
  assign load_job_beats[LOAD_TABLE*JOB_BEATS_W+:JOB_BEATS_W] = TABLE_BEATS[JOB_BEATS_W-1:0];

  // A beat is read only when the held one will be written out by the time
  // the new one lands, and never two in a row.
  assign client_take[CLIENT_TABLE] = !arrive_table && (table_hold_reg <= HOLD_TAKE_MAX);
  assign table_write = (table_hold_reg != 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tload_busy_reg <= 1'b0;
      table_hold_reg <= 2'd0;
      tload_done_reg <= 1'b0;
      table_seg_reg  <= {SEG_IDX_W{1'b0}};
    end else if (drain) begin
      tload_busy_reg <= 1'b0;
      table_hold_reg <= 2'd0;
      tload_done_reg <= 1'b0;
    end else begin
      tload_done_reg <= table_write && (&table_seg_reg);
      if (tload_accept) begin
        tload_busy_reg <= 1'b1;
        table_slot_reg <= tload_req_slot;
        table_seg_reg  <= {SEG_IDX_W{1'b0}};
      end else if (table_write) begin
        table_seg_reg <= table_seg_reg + 1'b1;
        if (&table_seg_reg) begin
          tload_busy_reg <= 1'b0;
        end
      end
      if (beat_table) begin
        table_hold_reg <= 2'd2;
      end else if (table_write) begin
        table_hold_reg <= table_hold_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_table) begin
      table_data_reg <= beat_data;
    end
  end

  assign table_wr_valid = table_write && live;
  assign table_wr_slot = table_slot_reg;
  assign table_wr_seg = table_seg_reg;
  assign table_wr_data = table_hold_reg[1] ? table_data_reg[SEG_W-1:0] : table_data_reg[BEAT_W-1:SEG_W];
  assign tload_done = tload_done_reg && live;

  // ==========================================================================
  // Type loader
  // ==========================================================================

  assign yload_req_ready = rst_n && (drain || (!yload_busy_reg && load_job_ready[LOAD_TYPE]));
  assign yload_accept = yload_req_valid && yload_req_ready && !drain;
  assign type_beats = {1'b0, type_entries[TYPE_IDX_W-1:3]} + |type_entries[2:0];
  assign load_job_valid[LOAD_TYPE] = yload_req_valid && !yload_busy_reg && !drain;
  assign load_job_addr[LOAD_TYPE*ADDR_W+:ADDR_W] = yload_req_addr;
  assign load_job_beats[LOAD_TYPE*JOB_BEATS_W+:JOB_BEATS_W] = {
    {(JOB_BEATS_W - TYPE_IDX_W + 2) {1'b0}}, type_beats
  };

  assign client_take[CLIENT_TYPE] = !arrive_type && (type_hold_reg <= HOLD_TAKE_MAX);
  assign type_write = (type_hold_reg != {TYPE_HOLD_W{1'b0}});
  assign type_fill = (type_left_reg >= TYPES_PER_BEAT) ? TYPES_PER_BEAT[TYPE_HOLD_W-1:0] :
      type_left_reg[TYPE_HOLD_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      yload_busy_reg <= 1'b0;
      type_hold_reg  <= {TYPE_HOLD_W{1'b0}};
      yload_done_reg <= 1'b0;
      type_left_reg  <= {TYPE_IDX_W{1'b0}};
      type_index_reg <= {TYPE_IDX_W{1'b0}};
      type_sub_reg   <= {TYPE_SUB_W{1'b0}};
    end else if (drain) begin
      yload_busy_reg <= 1'b0;
      type_hold_reg  <= {TYPE_HOLD_W{1'b0}};
      yload_done_reg <= 1'b0;
    end else begin
      yload_done_reg <= (type_write && type_hold_reg == 1 && type_left_reg == 0) ||
          (yload_accept && type_entries == 0);
      if (yload_accept) begin
        yload_busy_reg <= (type_entries != 0);
        type_left_reg  <= type_entries;
        type_index_reg <= {TYPE_IDX_W{1'b0}};
      end else if (beat_type) begin
        type_left_reg <= type_left_reg - {{(TYPE_IDX_W - TYPE_HOLD_W) {1'b0}}, type_fill};
      end
      if (type_write) begin
        type_index_reg <= type_index_reg + 1'b1;
        if (type_hold_reg == 1 && type_left_reg == 0) begin
          yload_busy_reg <= 1'b0;
        end
      end
      if (beat_type) begin
        type_hold_reg <= type_fill;
        type_sub_reg  <= {TYPE_SUB_W{1'b0}};
      end else if (type_write) begin
        type_hold_reg <= type_hold_reg - 1'b1;
        type_sub_reg  <= type_sub_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_type) begin
      type_data_reg <= beat_data;
    end
  end

  assign type_wr_valid = type_write && live;
  assign type_wr_index = type_index_reg;
  assign type_wr_data = type_data_reg[type_sub_reg*TYPE_ENTRY_W+:TYPE_ENTRY_W];
  assign yload_done = yload_done_reg && live;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign clients_idle = (desc_buf_count == 0) && (list_buf_count == 0) && !aload_busy_reg &&
      !atom_valid_reg && !aload_done_reg && !tload_busy_reg && !tload_done_reg &&
      !yload_busy_reg && !yload_done_reg && (hidx_buf_count == 0) && (hrec_buf_count == 0) &&
      (brd_buf_count == 0);

endmodule
