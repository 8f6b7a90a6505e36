// ============================================================================
// vmd_pipe_geom_chk.sv : geometry and segment index against section 7
// ============================================================================

module vmd_pipe_geom_chk (
    clk,
    rst_n,
    pos_i,
    pos_j,
    box,
    tilt,
    cutoff2,
    floor2,
    top,
    in_cutoff,
    clamp,
    seg,
    frac,
    distance,
    sign
);

  `include "vmd_defs.vh"

  localparam int D_W = DIST_LIMIT_LOG2;
  localparam int GEOM_W = 3 * D_W + 3;
  localparam int INDEX_W = 2 + SEG_IDX_W + HORNER_T_W;

  input logic clk;
  input logic rst_n;
  input logic [3*POS_W-1:0] pos_i;
  input logic [3*POS_W-1:0] pos_j;
  input logic [3*POS_W-1:0] box;
  input logic [3*POS_W-1:0] tilt;
  input logic [R2_W-1:0] cutoff2;
  input logic [R2_W-1:0] floor2;
  input logic [RUN_TOP_W-1:0] top;
  input logic in_cutoff;
  input logic clamp;
  input logic [SEG_IDX_W-1:0] seg;
  input logic [HORNER_T_W-1:0] frac;
  input logic [3*D_W-1:0] distance;
  input logic [2:0] sign;

  // Signed product term in half units: floor(m x |R| / 2^31), negative when
  // the difference sign and the register sign differ
  function automatic longint product_term(input logic [POS_W-1:0] u, input longint r);
    longint m;
    longint mag;
    m   = u[POS_W-1] ? (longint'(1) <<< POS_W) - longint'(u) : longint'(u);
    mag = (m * (r < 0 ? -r : r)) >>> 31;
    return (u[POS_W-1] ^ (r < 0)) ? -mag : mag;
  endfunction

  // Pair vector, distances, signs and r2
  logic [GEOM_W-1:0] geom_model;
  logic [  R2_W-1:0] r2_model;
  logic              shift_b_down;
  logic              shift_b_up;
  logic              shift_a_down;
  logic              shift_a_up;
  always_comb begin
    logic   [POS_W-1:0] u      [3];
    longint             ax;
    longint             by;
    longint             cz;
    longint             bx;
    longint             cx;
    longint             cy;
    longint             x0;
    longint             y0;
    longint             z0;
    longint             x1;
    longint             y1;
    longint             x2;
    longint             vec    [3];
    logic   [     63:0] r2_sum;
    logic               far;
    for (int a = 0; a < 3; a++) u[a] = pos_i[a*POS_W+:POS_W] - pos_j[a*POS_W+:POS_W];
    ax = longint'(box[0*POS_W+:POS_W]);
    by = longint'(box[1*POS_W+:POS_W]);
    cz = longint'(box[2*POS_W+:POS_W]);
    bx = longint'($signed(tilt[0*POS_W+:POS_W]));
    cx = longint'($signed(tilt[1*POS_W+:POS_W]));
    cy = longint'($signed(tilt[2*POS_W+:POS_W]));

    z0 = product_term(u[2], cz);
    y0 = product_term(u[1], by) + product_term(u[2], cy);
    x0 = product_term(u[0], ax) + product_term(u[1], bx) + product_term(u[2], cx);

    // Shift along b, then along a
    if (y0 > by) begin
      y1 = y0 - 2 * by;
      x1 = x0 - 2 * bx;
    end else if (y0 < -by) begin
      y1 = y0 + 2 * by;
      x1 = x0 + 2 * bx;
    end else begin
      y1 = y0;
      x1 = x0;
    end
    if (x1 > ax) x2 = x1 - 2 * ax;
    else if (x1 < -ax) x2 = x1 + 2 * ax;
    else x2 = x1;
    shift_b_down = y0 > by;
    shift_b_up   = y0 < -by;
    shift_a_down = x1 > ax;
    shift_a_up   = x1 < -ax;

    vec[0] = x2;
    vec[1] = y1;
    vec[2] = z0;
    r2_sum = '0;
    far    = 1'b0;
    for (int a = 0; a < 3; a++) begin
      longint d;
      d = (vec[a] < 0 ? -vec[a] : vec[a]) >>> 1;
      far = far || d >= (longint'(1) <<< D_W);
      r2_sum = r2_sum + ((64'(d[D_W-1:0]) * 64'(d[D_W-1:0])) >> 24);
      geom_model[3+a*D_W+:D_W] = d[D_W-1:0];
      geom_model[a] = vec[a] < 0;
    end
    r2_model = (far || r2_sum > 64'hFFFF_FFFF) ? '1 : r2_sum[R2_W-1:0];
  end

  // Cutoff, clamp, segment and Horner variable
  logic [INDEX_W-1:0] index_model;
  logic               index_valid;
  always_comb begin
    logic   [R2_W-1:0] q;
    int                p;
    int                w;
    longint            rem;
    longint            t;
    logic              below;
    below = r2_model < floor2;
    q = below ? floor2 : r2_model;
    p = 0;
    for (int k = 0; k < R2_W; k++) if (q[k]) p = k;
    w = p - 5;
    rem = longint'(q) & ((longint'(1) <<< w) - 1);
    t = (w >= HORNER_T_W) ? rem >>> (w - HORNER_T_W) : rem <<< (HORNER_T_W - w);
    index_model[INDEX_W-1] = r2_model < cutoff2;
    index_model[INDEX_W-2] = (r2_model < cutoff2) && below;
    index_model[HORNER_T_W+:SEG_IDX_W] = SEG_IDX_W'(32 * (p - (int'(top) - 8)) + ((q >> w) & 31));
    index_model[0+:HORNER_T_W] = t[HORNER_T_W-1:0];
    // The index is defined for runs whose floor is at least 2^(T - 8)
    index_valid = top >= 14 && top <= 32 && floor2 >= (33'd1 << (top - 8)) && q != 0;
  end

  // Expected outputs as a ring of GEOM_LAT entries, one written a cycle. The
  // entry at the write slot is the one due now.
  logic [ GEOM_W-1:0] geom_ring [GEOM_LAT];
  logic [INDEX_W-1:0] index_ring[GEOM_LAT];
  logic               valid_ring[GEOM_LAT];
  logic               known_ring[GEOM_LAT];
  int                 slot;
  always @(posedge clk) begin
    geom_ring[slot] <= geom_model;
    index_ring[slot] <= index_model;
    valid_ring[slot] <= index_valid;
    known_ring[slot] <= !$isunknown({pos_i, pos_j, box, tilt, cutoff2, floor2, top});
    slot <= slot == GEOM_LAT - 1 ? 0 : slot + 1;
  end

  // Cycles since reset
  int age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < GEOM_LAT) age <= age + 1;
  end

  // Operands of the properties, one bit each, which the simulator samples
  // far faster than the wide values
  logic               ready;
  logic [INDEX_W-1:0] index_expect;
  logic               clamp_due;
  logic               index_due;
  logic               distance_match;
  logic               cutoff_match;
  logic               clamp_match;
  logic               index_match;
  assign ready          = age >= GEOM_LAT && known_ring[slot] === 1'b1;
  assign index_expect   = index_ring[slot];
  assign clamp_due      = ready && valid_ring[slot];
  assign index_due      = clamp_due && index_expect[INDEX_W-1];
  assign distance_match = {distance, sign} == geom_ring[slot];
  assign cutoff_match   = in_cutoff == index_expect[INDEX_W-1];
  assign clamp_match    = clamp == index_expect[INDEX_W-2];
  assign index_match    = {seg, frac} == index_expect[SEG_IDX_W+HORNER_T_W-1:0];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_distance :
  assert property (ready |-> distance_match);
  a_cutoff :
  assert property (ready |-> cutoff_match);
  a_clamp :
  assert property (clamp_due |-> clamp_match);
  a_index :
  assert property (index_due |-> index_match);

  // Shifts in each direction, and both axes at once
  logic inputs_known;
  assign inputs_known = !$isunknown({pos_i, pos_j, box, tilt});

  c_shift_b_down :
  cover property (inputs_known && shift_b_down);
  c_shift_b_up :
  cover property (inputs_known && shift_b_up);
  c_shift_a_down :
  cover property (inputs_known && shift_a_down);
  c_shift_a_up :
  cover property (inputs_known && shift_a_up);
  c_shift_both :
  cover property (inputs_known && (shift_b_down || shift_b_up) && (shift_a_down || shift_a_up));

endmodule
