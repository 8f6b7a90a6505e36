// ============================================================================
// vmd_spread_calc_fv.sv : proof harness for the spread datapath
// ============================================================================

// Two atoms with free fractions, charges and grid sizes enter as planes 0 to
// 3 each, in order, with advance, idle cycles and flush pulses free. A flush
// ends the atom in progress, and the next beat offered is the next atom's
// plane 0. The number of every beat moves through the harness's own pipeline
// of positions, so the harness knows where each beat is without reading the
// design.

`ifndef FV_LATENCY
`define FV_LATENCY 15
`endif

module vmd_spread_calc_fv (
    clk,
    offer,
    advance,
    flush,
    junk_pos,
    junk_charge,
    junk_plane,
    junk_grid,
    junk_last
);

  `include "vmd_defs.vh"

  localparam LATENCY = `FV_LATENCY;
  localparam ATOMS = 2;
  localparam BEATS = ATOMS * SPREAD_ORDER;
  localparam W_W = SPREAD_WEIGHT_W;
  localparam P_W = SPREAD_IDX_W;
  localparam EXPLICIT_W = (SPREAD_ORDER - 1) * W_W;

  // Positions at which the datapath reads the unit and its weight sets
  localparam X_POS = 8;
  localparam Y_POS = 9;
  localparam Z_EARLY_POS = 9;
  localparam Z_POS = 12;
  localparam OUT_POS = LATENCY;

  input logic clk;
  input logic offer;
  input logic advance;
  input logic flush;
  input logic [3*POS_W-1:0] junk_pos;
  input logic [CHARGE_W-1:0] junk_charge;
  input logic [1:0] junk_plane;
  input logic [SPREAD_GRID_W-1:0] junk_grid;
  input logic junk_last;

  // ==========================================================================
  // Atoms
  // ==========================================================================

  // Registers with no reset that only hold their value, so each atom is free
  // but the same on every plane
  logic [ATOMS-1:0][      3*POS_W-1:0] pos_reg;
  logic [ATOMS-1:0][     CHARGE_W-1:0] charge_reg;
  logic [ATOMS-1:0][SPREAD_GRID_W-1:0] grid_reg;
  logic [ATOMS-1:0][ SPREAD_ORDER-1:0] last_reg;

  always_ff @(posedge clk) begin
    pos_reg    <= pos_reg;
    charge_reg <= charge_reg;
    grid_reg   <= grid_reg;
    last_reg   <= last_reg;
  end

  for (genvar a = 0; a < ATOMS; a++) begin : g_range
    always_comb begin
      assume (int'(grid_reg[a][SPREAD_KX_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
      assume (int'(grid_reg[a][SPREAD_KY_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
      assume (int'(grid_reg[a][SPREAD_KZ_LSB+:SPREAD_K_W]) inside {[SPREAD_K_MIN : SPREAD_K_MAX]});
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Reset in the first cycle, then the beats in order while offered
  logic       started_reg = 1'b0;
  logic [3:0] next_reg;
  logic       rst_n;
  logic       in_valid;
  logic       enter;
  logic       atom;
  logic [1:0] plane;

  always_ff @(posedge clk) started_reg <= 1'b1;

  assign rst_n    = started_reg;
  assign atom     = next_reg[2];
  assign plane    = next_reg[1:0];
  assign in_valid = offer && next_reg < BEATS;
  assign enter    = rst_n && advance && in_valid && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_reg <= '0;
    end else begin
      if (flush) begin
        // The atom in progress is dropped
        if (next_reg[1:0] != 2'd0) next_reg <= {next_reg[3:2] + 2'd1, 2'd0};
      end else if (enter) begin
        next_reg <= next_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                      out_valid;
  logic [        BEAT_W-1:0] out_data;
  logic [SPREAD_INDEX_W-1:0] out_index;
  logic                      out_last;
  logic                      busy;

  vmd_spread_calc u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .flush    (flush),
      .in_valid (in_valid),
      .in_pos   (in_valid ? pos_reg[atom] : junk_pos),
      .in_charge(in_valid ? charge_reg[atom] : junk_charge),
      .in_plane (in_valid ? plane : junk_plane),
      .in_grid  (in_valid ? grid_reg[atom] : junk_grid),
      .in_last  (in_valid ? last_reg[atom][plane] : junk_last),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_index(out_index),
      .out_last (out_last),
      .busy     (busy)
  );

  // ==========================================================================
  // Beats in flight
  // ==========================================================================

  // Every beat moves one position per advancing cycle, and a flush drops
  // them all. Entry k - 1 holds the beat at position k.
  logic [OUT_POS-1:0] ghost_valid_reg;
  logic [OUT_POS-1:0][2:0] ghost_beat_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ghost_valid_reg <= '0;
    end else if (advance) begin
      ghost_valid_reg <= {ghost_valid_reg[OUT_POS-2:0], enter};
      ghost_beat_reg  <= {ghost_beat_reg[OUT_POS-2:0], next_reg[2:0]};
    end
  end

  // Beat at a position: valid, atom and plane
  function automatic logic at(input int position);
    at = ghost_valid_reg[position-1];
  endfunction

  function automatic logic atom_at(input int position);
    atom_at = ghost_beat_reg[position-1][2];
  endfunction

  function automatic logic [1:0] plane_at(input int position);
    plane_at = ghost_beat_reg[position-1][1:0];
  endfunction

  function automatic logic start_at(input int position);
    start_at = ghost_valid_reg[position-1] && ghost_beat_reg[position-1][1:0] == 2'd0;
  endfunction

  // ==========================================================================
  // Unit outputs seen by each atom
  // ==========================================================================

  // Values of the weight unit in the advancing cycles in which the atom's
  // plane 0 passes the positions where the datapath reads the unit
  logic [ATOMS-1:0][SPREAD_ORDER*W_W-1:0] x_weights_reg;
  logic [ATOMS-1:0][SPREAD_ORDER*P_W-1:0] x_points_reg;
  logic [ATOMS-1:0][      EXPLICIT_W-1:0] y_weights_reg;
  logic [ATOMS-1:0]                       y_two_reg;
  logic [ATOMS-1:0][             P_W-1:0] y_point_reg;
  logic [ATOMS-1:0][      EXPLICIT_W-1:0] z_weights_reg;
  logic [ATOMS-1:0]                       z_two_reg;
  logic [ATOMS-1:0][             P_W-1:0] z_point_reg;

  always_ff @(posedge clk) begin
    if (advance && start_at(X_POS)) begin
      x_weights_reg[atom_at(X_POS)] <= u_dut.unit_weights;
      x_points_reg[atom_at(X_POS)]  <= u_dut.unit_points;
      y_weights_reg[atom_at(X_POS)] <= u_dut.unit_explicit;
      y_two_reg[atom_at(X_POS)]     <= u_dut.unit_remainder_two;
      y_point_reg[atom_at(X_POS)]   <= u_dut.unit_first_point;
    end
    if (advance && start_at(Z_EARLY_POS)) begin
      z_weights_reg[atom_at(Z_EARLY_POS)] <= u_dut.unit_explicit;
      z_two_reg[atom_at(Z_EARLY_POS)]     <= u_dut.unit_remainder_two;
      z_point_reg[atom_at(Z_EARLY_POS)]   <= u_dut.unit_first_point;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Axis fed to the unit with plane 0 at positions 1, 2 and 3
  logic feed_match;

  always_comb begin
    feed_match = 1'b1;
    if (start_at(1)) begin
      feed_match = u_dut.u_weights.in_fraction == pos_reg[atom_at(1)][0+:POS_W] &&
          u_dut.u_weights.in_size == grid_reg[atom_at(1)][SPREAD_KX_LSB+:SPREAD_K_W];
    end else if (start_at(2)) begin
      feed_match = u_dut.u_weights.in_fraction == pos_reg[atom_at(2)][POS_W+:POS_W] &&
          u_dut.u_weights.in_size == grid_reg[atom_at(2)][SPREAD_KY_LSB+:SPREAD_K_W];
    end else if (start_at(3)) begin
      feed_match = u_dut.u_weights.in_fraction == pos_reg[atom_at(3)][2*POS_W+:POS_W] &&
          u_dut.u_weights.in_size == grid_reg[atom_at(3)][SPREAD_KZ_LSB+:SPREAD_K_W];
    end
  end

  // Plane operands. Plane 0 reads the unit in the cycle that the harness
  // records it.
  logic x_match;
  logic [CHARGE_W-1:0] x_charge;
  logic [CHARGE_W-1:0] x_magnitude;
  logic [W_W-1:0] x_weight;

  always_comb begin
    x_charge = charge_reg[atom_at(X_POS)];
    x_magnitude = x_charge[CHARGE_W-1] ? -x_charge : x_charge;
    x_weight = plane_at(X_POS) == 2'd0 ? u_dut.unit_weights[0+:W_W] :
        x_weights_reg[atom_at(X_POS)][plane_at(X_POS)*W_W+:W_W];
    x_match = !at(X_POS) || (u_dut.u_prod.in_magnitude == x_magnitude &&
                             u_dut.u_prod.in_negative == x_charge[CHARGE_W-1] &&
                             u_dut.u_prod.in_weight_x == x_weight);
  end

  // Weight sets of the rows and points
  wire y_match = !at(Y_POS) || (u_dut.u_prod.in_weights_y == y_weights_reg[atom_at(Y_POS)] &&
                                u_dut.u_prod.in_remainder_two_y == y_two_reg[atom_at(Y_POS)]);
  wire z_match = !at(Z_POS) || (u_dut.u_prod.in_weights_z == z_weights_reg[atom_at(Z_POS)] &&
                                u_dut.u_prod.in_remainder_two_z == z_two_reg[atom_at(Z_POS)]);

  // Points and last flag of the presented beat
  logic out_match;

  always_comb begin
    out_match = !at(OUT_POS) || (out_index == {
      z_point_reg[atom_at(OUT_POS)],
      y_point_reg[atom_at(OUT_POS)],
      x_points_reg[atom_at(OUT_POS)][plane_at(OUT_POS)*P_W+:P_W]
    } && out_last == last_reg[atom_at(OUT_POS)][plane_at(OUT_POS)]);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FV_FLOW
  // Exactly the beats that entered leave, in order, each the latency after
  // its entry, and none that a flush dropped
  a_presented :
  assert property (@(posedge clk) !rst_n || out_valid == at(OUT_POS));
  a_busy :
  assert property (@(posedge clk) !rst_n || busy == |ghost_valid_reg);
`endif

`ifdef FV_OPERANDS
  // Every register of the datapath other than the valid and start bits,
  // which a flush clears, is written only with advance, so a stall only
  // repeats a state
  always_comb assume (advance);

  a_feed :
  assert property (@(posedge clk) !rst_n || !advance || feed_match);
  a_plane_operands :
  assert property (@(posedge clk) !rst_n || !advance || x_match);
  a_row_weights :
  assert property (@(posedge clk) !rst_n || !advance || y_match);
  a_point_weights :
  assert property (@(posedge clk) !rst_n || !advance || z_match);
  a_index :
  assert property (@(posedge clk) !rst_n || out_match);
`endif

  // The second atom leaves, its plane 0 having entered right behind the
  // first atom's plane 3, and a flush drops an atom in progress
  logic adjacent_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adjacent_reg <= 1'b0;
    end else if (enter && next_reg == 4'd4) begin
      adjacent_reg <= at(1) && ghost_beat_reg[0] == 3'd3;
    end
  end

  c_back_to_back :
  cover property (@(posedge clk) rst_n && at(OUT_POS) && ghost_beat_reg[OUT_POS-1] == 3'd7 &&
                  adjacent_reg);
  c_flush_in_atom :
  cover property (@(posedge clk) rst_n && flush && |ghost_valid_reg && next_reg[1:0] != 2'd0);
  c_negative_out :
  cover property (@(posedge clk) rst_n && at(OUT_POS) && ghost_beat_reg[OUT_POS-1] == 3'd7 &&
                  charge_reg[1][CHARGE_W-1]);

endmodule
