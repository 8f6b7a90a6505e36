// ============================================================================
// vmd_dma_rd_chk.sv : slot ownership and delivery order of DMA reads
// ============================================================================

module vmd_dma_rd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        drain,
    input logic        ar_push,
    input logic [ 2:0] ar_client,
    input logic [ 3:0] free_slot,
    input logic [ 3:0] ar_push_len,
    input logic [15:0] slot_busy_reg,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 3:0] m_axi_arid,
    input logic        land_hit,
    input logic [ 3:0] r_id_reg,
    input logic        r_err_reg,
    input logic        dl_fire,
    input logic [ 2:0] dl_client,
    input logic [ 7:0] dl_addr,
    input logic        dl_err,
    input logic [ 7:0] client_take,
    input logic        err_valid
);

  localparam CLIENTS = 8;
  localparam CLIENT_LIST = 1;
  localparam CLIENT_HIDX = 5;
  localparam CLIENT_HREC = 6;
  localparam CLIENT_BUILD = 7;
  localparam CLIENT_SLOTS = 4;
  localparam HREC_SLOTS = 14;
  localparam BUILD_SLOTS = 15;
  localparam NO_ERROR = 16;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  // Per slot: owner, length, live and not discarded, beats landed, first
  // beat with an error response
  logic [2:0] owner         [     16];
  logic [3:0] last_beat     [     16];
  logic       live          [     16];
  int         landed        [     16];
  int         first_error   [     16];

  // Per client: slots in address order and the next beat due
  logic [3:0] order         [CLIENTS] [16];
  int         order_wr      [CLIENTS];
  int         order_rd      [CLIENTS];
  int         next_beat     [CLIENTS];
  int         held          [CLIENTS];

  logic       ar_fire;
  logic [3:0] dl_slot;
  logic [3:0] dl_beat;
  logic       order_head_ok;
  logic       dl_import;
  logic       land_import;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign dl_slot = dl_addr[7:4];
  assign dl_beat = dl_addr[3:0];
  assign dl_import = dl_client == CLIENT_HIDX || dl_client == CLIENT_HREC ||
      dl_client == CLIENT_BUILD;
  assign land_import = owner[r_id_reg] == CLIENT_HIDX || owner[r_id_reg] == CLIENT_HREC ||
      owner[r_id_reg] == CLIENT_BUILD;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      held[c] = 0;
      for (int s = 0; s < 16; s++) begin
        if (live[s] && int'(owner[s]) == c) held[c] = held[c] + 1;
      end
    end
    order_head_ok = (order_wr[dl_client] != order_rd[dl_client]) &&
        (order[dl_client][order_rd[dl_client]%16] == dl_slot) && (next_beat[dl_client] == int'(dl_beat));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) begin
        live[s] <= 1'b0;
      end
      for (int c = 0; c < CLIENTS; c++) begin
        order_wr[c]  <= 0;
        order_rd[c]  <= 0;
        next_beat[c] <= 0;
      end
    end else begin
      for (int s = 0; s < 16; s++) begin
        if (ar_push && int'(free_slot) == s) begin
          owner[s]       <= ar_client;
          last_beat[s]   <= ar_push_len;
          live[s]        <= 1'b1;
          landed[s]      <= 0;
          first_error[s] <= NO_ERROR;
        end else begin
          if (land_hit && int'(r_id_reg) == s) begin
            landed[s] <= landed[s] + 1;
            if (r_err_reg && first_error[s] == NO_ERROR) first_error[s] <= landed[s];
          end
          if (drain || (dl_fire && int'(dl_slot) == s && dl_beat == last_beat[s])) live[s] <= 1'b0;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (drain) begin
          order_wr[c]  <= 0;
          order_rd[c]  <= 0;
          next_beat[c] <= 0;
        end else begin
          if (ar_fire && live[m_axi_arid] && int'(owner[m_axi_arid]) == c) begin
            order[c][order_wr[c]%16] <= m_axi_arid;
            order_wr[c] <= order_wr[c] + 1;
          end
          if (dl_fire && int'(dl_client) == c) begin
            if (dl_beat == last_beat[dl_slot]) begin
              next_beat[c] <= 0;
              order_rd[c]  <= order_rd[c] + 1;
            end else begin
              next_beat[c] <= next_beat[c] + 1;
            end
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Slots
  // ==========================================================================

  a_alloc_free_slot :
  assert property (ar_push |-> !slot_busy_reg[free_slot]);
  a_slots_per_client :
  assert property (held[0] <= CLIENT_SLOTS && held[2] <= CLIENT_SLOTS &&
      held[3] <= CLIENT_SLOTS && held[4] <= CLIENT_SLOTS);
  a_slots_import_index :
  assert property (held[CLIENT_HIDX] <= CLIENT_SLOTS);
  a_slots_import_records :
  assert property (held[CLIENT_HREC] <= HREC_SLOTS);
  a_slots_builder :
  assert property (held[CLIENT_BUILD] <= BUILD_SLOTS);
  a_land_busy :
  assert property (land_hit |-> landed[r_id_reg] <= int'(last_beat[r_id_reg]));

  // ==========================================================================
  // Delivery
  // ==========================================================================

  // Beats leave each client's slots in address order, only once landed and
  // only when the client has room. Import beats go on past an error response
  // and are marked from the first errored beat of their read on, beats of
  // other clients stop there.
  a_deliver_order :
  assert property (dl_fire |-> order_head_ok);
  a_deliver_owner :
  assert property (dl_fire |-> live[dl_slot] && owner[dl_slot] == dl_client);
  a_deliver_landed :
  assert property (dl_fire |-> landed[dl_slot] > int'(dl_beat));
  a_deliver_no_error :
  assert property (dl_fire && !dl_import |-> int'(dl_beat) < first_error[dl_slot]);
  a_deliver_error_mark :
  assert property (dl_fire |-> dl_err == (dl_import && int'(dl_beat) >= first_error[dl_slot]));
  a_deliver_room :
  assert property (dl_fire |-> client_take[dl_client]);
  a_deliver_no_drain :
  assert property (drain |-> !dl_fire && !ar_push);

  // An import or builder read error is never reported.
  a_import_error_quiet :
  assert property (land_hit && r_err_reg && land_import |=> !err_valid);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_list_all_slots :
  cover property (held[CLIENT_LIST] == 16);
  c_client_limit :
  cover property (held[0] == CLIENT_SLOTS || held[2] == CLIENT_SLOTS);
  c_import_index_limit :
  cover property (held[CLIENT_HIDX] == CLIENT_SLOTS);
  c_import_records_limit :
  cover property (held[CLIENT_HREC] == HREC_SLOTS);
  c_builder_limit :
  cover property (held[CLIENT_BUILD] == BUILD_SLOTS);
  c_import_error_beat :
  cover property (dl_fire && dl_err);
  c_interleaved_landing :
  cover property (land_hit ##1 land_hit && r_id_reg != $past(r_id_reg));

endmodule
