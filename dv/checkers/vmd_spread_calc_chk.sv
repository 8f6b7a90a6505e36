// ============================================================================
// vmd_spread_calc_chk.sv : atom order, charge sum and grid value range
// ============================================================================

module vmd_spread_calc_chk (
    clk,
    rst_n,
    advance,
    flush,
    in_valid,
    in_pos,
    in_charge,
    in_plane,
    in_grid,
    in_last,
    out_valid,
    out_data,
    out_index,
    out_last,
    busy
);

  `include "vmd_defs.vh"

  localparam DEPTH = 64;
  localparam longint WEIGHT_MAX = 43691;
  localparam KEY_W = 3 * POS_W + CHARGE_W + SPREAD_GRID_W;

  input logic clk;
  input logic rst_n;
  input logic advance;
  input logic flush;
  input logic in_valid;
  input logic [3*POS_W-1:0] in_pos;
  input logic [CHARGE_W-1:0] in_charge;
  input logic [1:0] in_plane;
  input logic [SPREAD_GRID_W-1:0] in_grid;
  input logic in_last;
  input logic out_valid;
  input logic [BEAT_W-1:0] out_data;
  input logic [SPREAD_INDEX_W-1:0] out_index;
  input logic out_last;
  input logic busy;

  // ==========================================================================
  // Beats in flight
  // ==========================================================================

  // Beats taken in order, each with the advancing cycle it entered on
  logic   [KEY_W-1:0] key_q         [DEPTH];
  logic   [      1:0] plane_q       [DEPTH];
  logic               last_q        [DEPTH];
  longint             stamp_q       [DEPTH];
  int                 head;
  int                 tail;
  int                 count;
  longint             steps;

  // Latency of the first beat out, which every later beat must repeat
  logic               latency_known;
  longint             latency;

  logic               enter;
  logic               leave;
  logic   [KEY_W-1:0] in_key;

  assign enter  = advance && in_valid && !flush;
  assign leave  = advance && out_valid && !flush;
  assign in_key = {in_charge, in_grid, in_pos};
  assign count  = tail - head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head          <= 0;
      tail          <= 0;
      steps         <= 0;
      latency_known <= 1'b0;
    end else if (flush) begin
      head <= tail;
    end else begin
      if (advance) steps <= steps + 1;
      if (enter) begin
        key_q[tail%DEPTH]   <= in_key;
        plane_q[tail%DEPTH] <= in_plane;
        last_q[tail%DEPTH]  <= in_last;
        stamp_q[tail%DEPTH] <= steps;
        tail                <= tail + 1;
      end
      if (leave && count != 0) begin
        head          <= head + 1;
        latency_known <= 1'b1;
        if (!latency_known) latency <= steps - stamp_q[head%DEPTH];
      end
    end
  end

  // ==========================================================================
  // Atom entering
  // ==========================================================================

  // The datapath forms the weights once per atom from its plane 0, so the
  // planes of an atom enter in order with the fields of its plane 0
  logic [      1:0] next_plane;
  logic [KEY_W-1:0] start_key;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_plane <= 2'd0;
    end else if (enter) begin
      next_plane <= in_plane + 2'd1;
      if (in_plane == 2'd0) start_key <= in_key;
    end
  end

  // ==========================================================================
  // Presented beat
  // ==========================================================================

  logic signed [CHARGE_W-1:0] charge;
  logic [SPREAD_GRID_W-1:0] grid;
  logic [1:0] plane;
  longint magnitude;
  longint bound;
  longint beat_sum;
  logic values_in_range;
  int size_x;
  int size_y;
  int size_z;
  logic sizes_valid;
  logic [SPREAD_IDX_W-1:0] index_x;
  logic [SPREAD_IDX_W-1:0] index_y;
  logic [SPREAD_IDX_W-1:0] index_z;

  assign {charge, grid} = key_q[head%DEPTH][KEY_W-1:3*POS_W];
  assign plane = plane_q[head%DEPTH];
  assign index_x = out_index[SPREAD_TU_X_LSB+:SPREAD_IDX_W];
  assign index_y = out_index[SPREAD_TU_Y_LSB+:SPREAD_IDX_W];
  assign index_z = out_index[SPREAD_TU_Z_LSB+:SPREAD_IDX_W];
  assign size_x = int'(grid[SPREAD_KX_LSB+:SPREAD_K_W]);
  assign size_y = int'(grid[SPREAD_KY_LSB+:SPREAD_K_W]);
  assign size_z = int'(grid[SPREAD_KZ_LSB+:SPREAD_K_W]);
  assign sizes_valid = size_x inside {[SPREAD_K_MIN : SPREAD_K_MAX]} &&
      size_y inside {[SPREAD_K_MIN : SPREAD_K_MAX]} && size_z inside {[SPREAD_K_MIN : SPREAD_K_MAX]};

  // Every value carries the sign of q or is zero, and none exceeds |q|
  // times the largest weight. A value of the opposite sign is a remainder
  // that fell below its exact value.
  always_comb begin
    longint value;
    magnitude       = charge < 0 ? -longint'(charge) : longint'(charge);
    bound           = magnitude * WEIGHT_MAX;
    beat_sum        = 0;
    values_in_range = 1'b1;
    for (int i = 0; i < SPREAD_VALS; i++) begin
      value    = longint'($signed(out_data[i*SPREAD_VAL_W+:SPREAD_VAL_W]));
      beat_sum = beat_sum + value;
      if (charge > 0 && (value < 0 || value > bound)) values_in_range = 1'b0;
      if (charge < 0 && (value > 0 || -value > bound)) values_in_range = 1'b0;
      if (charge == 0 && value != 0) values_in_range = 1'b0;
    end
  end

  // ==========================================================================
  // Atom in progress
  // ==========================================================================

  // The four planes of one atom leave one after another with the same key
  logic                      atom_open;
  logic   [       KEY_W-1:0] atom_key;
  logic   [             1:0] atom_plane;
  longint                    atom_sum;
  logic   [SPREAD_IDX_W-1:0] atom_x;
  logic   [SPREAD_IDX_W-1:0] atom_y;
  logic   [SPREAD_IDX_W-1:0] atom_z;
  logic                      continues;
  int                        expected_x;

  assign continues  = atom_open && plane == atom_plane + 2'd1 && key_q[head%DEPTH] == atom_key;
  assign expected_x = size_x != 0 ? (int'(atom_x) + int'(plane)) % size_x : 0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      atom_open <= 1'b0;
    end else if (leave && count != 0) begin
      if (plane == 2'd0) begin
        atom_open  <= 1'b1;
        atom_key   <= key_q[head%DEPTH];
        atom_plane <= 2'd0;
        atom_sum   <= beat_sum;
        atom_x     <= index_x;
        atom_y     <= index_y;
        atom_z     <= index_z;
      end else if (continues && plane != 2'd3) begin
        atom_plane <= plane;
        atom_sum   <= atom_sum + beat_sum;
      end else begin
        atom_open <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  a_reset_clear :
  assert property (disable iff (1'b0) !rst_n |=> !out_valid && !busy);
  a_flags_known :
  assert property (!$isunknown({out_valid, busy}));
  a_beat_known :
  assert property (out_valid |-> !$isunknown({out_data, out_index, out_last}));

  // In order, nothing made up or lost, and a fixed latency
  a_out_entered :
  assert property (out_valid |-> count != 0);
  a_busy :
  assert property (busy == (count != 0));
  a_depth :
  assert property (count < DEPTH);
  a_latency :
  assert property (leave && count != 0 && latency_known |-> steps - stamp_q[head%DEPTH] == latency);
  a_out_last :
  assert property (out_valid && count != 0 |-> out_last == last_q[head%DEPTH]);

  // ==========================================================================
  // Atom order at the input
  // ==========================================================================

  a_plane_order :
  assert property (enter |-> in_plane == next_plane);
  a_atom_fields :
  assert property (enter && in_plane != 2'd0 |-> in_key == start_key);

  // ==========================================================================
  // Values
  // ==========================================================================

  a_value_range :
  assert property (out_valid && count != 0 |-> values_in_range);

  // The four beats of an atom sum to exactly q x 2^16
  a_charge_sum :
  assert property (leave && count != 0 && continues && plane == 2'd3 |->
      atom_sum + beat_sum == longint'(charge) * 65536);

  // ==========================================================================
  // Grid indices
  // ==========================================================================

  a_index_range :
  assert property (out_valid && count != 0 && sizes_valid |->
      int'(index_x) < size_x && int'(index_y) < size_y && int'(index_z) < size_z);
  a_index_plane :
  assert property (out_valid && count != 0 && continues |->
      int'(index_x) == expected_x && index_y == atom_y && index_z == atom_z);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  c_atom_summed :
  cover property (leave && continues && plane == 2'd3);
  c_negative_atom :
  cover property (leave && continues && plane == 2'd3 && charge < 0);
  c_stall_at_out :
  cover property (out_valid && !advance);
  c_flush_busy :
  cover property (flush && busy);
  c_flush_in_atom :
  cover property (flush && next_plane != 2'd0);
  c_start_behind_atom :
  cover property (enter && in_plane == 2'd0 && busy);

endmodule
