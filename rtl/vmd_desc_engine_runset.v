// ============================================================================
// vmd_desc_engine_runset.v : run register snapshot and the two run sets
// ============================================================================

module vmd_desc_engine_runset (
    clk,
    rst_n,
    box_x,
    box_y,
    box_z,
    box_bx,
    box_cx,
    box_cy,
    cutoff2,
    floor2,
    class_map,
    run_ntypes,
    run_energy,
    run_virial,
    run_groups,
    load_valid,
    load_tag,
    needed_slots,
    run_set0,
    run_set1
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [POS_W-1:0] box_x;
  input wire [POS_W-1:0] box_y;
  input wire [POS_W-1:0] box_z;
  input wire [POS_W-1:0] box_bx;
  input wire [POS_W-1:0] box_cx;
  input wire [POS_W-1:0] box_cy;
  input wire [R2_W-1:0] cutoff2;
  input wire [R2_W-1:0] floor2;
  input wire [CMAP_W-1:0] class_map;
  input wire [NTYPES_W-1:0] run_ntypes;
  input wire run_energy;
  input wire run_virial;
  input wire run_groups;
  input wire load_valid;
  input wire load_tag;
  output wire [SLOTS-1:0] needed_slots;
  output wire [RUN_SET_W-1:0] run_set0;
  output wire [RUN_SET_W-1:0] run_set1;

  // ==========================================================================
  // Snapshot
  // ==========================================================================

  // The registers pass through three stages so that RUN_TOP and the floor are
  // computed one step a cycle. A run samples the last stage, which trails the
  // registers by three cycles. Firmware writes the registers well ahead of
  // the doorbell of the run that uses them.
  reg     [    POS_W-1:0] snap1_box_x_reg;
  reg     [    POS_W-1:0] snap1_box_y_reg;
  reg     [    POS_W-1:0] snap1_box_z_reg;
  reg     [    POS_W-1:0] snap1_box_bx_reg;
  reg     [    POS_W-1:0] snap1_box_cx_reg;
  reg     [    POS_W-1:0] snap1_box_cy_reg;
  reg     [     R2_W-1:0] snap1_cutoff2_reg;
  reg     [     R2_W-1:0] snap1_floor2_reg;
  reg     [   CMAP_W-1:0] snap1_cmap_reg;
  reg     [     R2_W-1:0] snap1_cut_m1_reg;
  reg     [    POS_W-1:0] snap2_box_x_reg;
  reg     [    POS_W-1:0] snap2_box_y_reg;
  reg     [    POS_W-1:0] snap2_box_z_reg;
  reg     [    POS_W-1:0] snap2_box_bx_reg;
  reg     [    POS_W-1:0] snap2_box_cx_reg;
  reg     [    POS_W-1:0] snap2_box_cy_reg;
  reg     [     R2_W-1:0] snap2_cutoff2_reg;
  reg     [     R2_W-1:0] snap2_floor2_reg;
  reg     [   CMAP_W-1:0] snap2_cmap_reg;
  reg     [RUN_TOP_W-1:0] snap2_top_reg;
  reg     [    SLOTS-1:0] snap2_needed_reg;
  reg     [    POS_W-1:0] snap3_box_x_reg;
  reg     [    POS_W-1:0] snap3_box_y_reg;
  reg     [    POS_W-1:0] snap3_box_z_reg;
  reg     [    POS_W-1:0] snap3_box_bx_reg;
  reg     [    POS_W-1:0] snap3_box_cx_reg;
  reg     [    POS_W-1:0] snap3_box_cy_reg;
  reg     [     R2_W-1:0] snap3_cutoff2_reg;
  reg     [     R2_W-1:0] snap3_floor_reg;
  reg     [   CMAP_W-1:0] snap3_cmap_reg;
  reg     [RUN_TOP_W-1:0] snap3_top_reg;
  reg     [    SLOTS-1:0] snap3_needed_reg;
  reg     [RUN_TOP_W-1:0] top_value;
  reg     [    SLOTS-1:0] needed_value;

  integer                 bit_index;
  integer                 class_index;

  // bitlength of CUTOFF2 - 1
  always @(*) begin
    top_value = {RUN_TOP_W{1'b0}};
    for (bit_index = 0; bit_index < R2_W; bit_index = bit_index + 1) begin
      if (snap1_cut_m1_reg[bit_index]) begin
        top_value = bit_index[RUN_TOP_W-1:0] + 1'b1;
      end
    end
  end

  // Slots named by an enabled lane of classes 0 to 2
  always @(*) begin
    needed_value = {SLOTS{1'b0}};
    for (class_index = 0; class_index < 3; class_index = class_index + 1) begin
      if (snap1_cmap_reg[class_index*8+CMAP_DISP_ON]) begin
        needed_value[snap1_cmap_reg[class_index*8+CMAP_DISP_SEL]?4 : 0] = 1'b1;
      end
      if (snap1_cmap_reg[class_index*8+CMAP_REP_ON]) begin
        needed_value[snap1_cmap_reg[class_index*8+CMAP_REP_SEL]?5 : 1] = 1'b1;
      end
      if (snap1_cmap_reg[class_index*8+CMAP_ELEC_ON]) begin
        case (snap1_cmap_reg[class_index*8+CMAP_ELEC_SEL+:2])
          2'd0: needed_value[2] = 1'b1;
          2'd1: needed_value[3] = 1'b1;
          2'd2: needed_value[6] = 1'b1;
          default: needed_value[7] = 1'b1;
        endcase
      end
    end
  end

  // Table floor: FLOOR2 held below 2^RUN_TOP, and at least 2^(RUN_TOP - 8).
  // Both limits are masks of the powers of two, so no compare is needed.
  wire [RUN_TOP_W-1:0] floor_shift = (snap2_top_reg > 6'd8) ? snap2_top_reg - 6'd8 : 6'd0;
  wire [R2_W-1:0] floor_min = {{(R2_W - 1) {1'b0}}, 1'b1} << floor_shift;
  wire [R2_W-1:0] floor_high = {R2_W{1'b1}} << floor_shift;
  wire [     R2_W-1:0] floor_cap = (snap2_top_reg >= 6'd32) ? {R2_W{1'b1}} :
      ~({R2_W{1'b1}} << snap2_top_reg);
  wire floor_over = |(snap2_floor2_reg & ~floor_cap);
  wire floor_above = |(snap2_floor2_reg & floor_high);

  always @(posedge clk) begin
    snap1_box_x_reg   <= box_x;
    snap1_box_y_reg   <= box_y;
    snap1_box_z_reg   <= box_z;
    snap1_box_bx_reg  <= box_bx;
    snap1_box_cx_reg  <= box_cx;
    snap1_box_cy_reg  <= box_cy;
    snap1_cutoff2_reg <= cutoff2;
    snap1_floor2_reg  <= floor2;
    snap1_cmap_reg    <= class_map;
    snap1_cut_m1_reg  <= cutoff2 - 1'b1;

    snap2_box_x_reg   <= snap1_box_x_reg;
    snap2_box_y_reg   <= snap1_box_y_reg;
    snap2_box_z_reg   <= snap1_box_z_reg;
    snap2_box_bx_reg  <= snap1_box_bx_reg;
    snap2_box_cx_reg  <= snap1_box_cx_reg;
    snap2_box_cy_reg  <= snap1_box_cy_reg;
    snap2_cutoff2_reg <= snap1_cutoff2_reg;
    snap2_floor2_reg  <= snap1_floor2_reg;
    snap2_cmap_reg    <= snap1_cmap_reg;
    snap2_top_reg     <= top_value;
    snap2_needed_reg  <= needed_value;

    snap3_box_x_reg   <= snap2_box_x_reg;
    snap3_box_y_reg   <= snap2_box_y_reg;
    snap3_box_z_reg   <= snap2_box_z_reg;
    snap3_box_bx_reg  <= snap2_box_bx_reg;
    snap3_box_cx_reg  <= snap2_box_cx_reg;
    snap3_box_cy_reg  <= snap2_box_cy_reg;
    snap3_cutoff2_reg <= snap2_cutoff2_reg;
    snap3_floor_reg   <= floor_over ? floor_cap : floor_above ? snap2_floor2_reg : floor_min;
    snap3_cmap_reg    <= snap2_cmap_reg;
    snap3_top_reg     <= snap2_top_reg;
    snap3_needed_reg  <= snap2_needed_reg;
  end

  // ==========================================================================
  // Run sets
  // ==========================================================================

  // A set is written only when a run with its tag starts, which waits until
  // the tag is free, so a run in flight keeps the values it sampled.
  reg [RUN_SET_W-1:0] run_set_reg[0:1];

  wire [RUN_SET_W-1:0] run_set_value = {
    run_groups,
    snap3_box_cy_reg,
    snap3_box_cx_reg,
    snap3_box_bx_reg,
    run_ntypes,
    snap3_top_reg,
    run_virial,
    run_energy,
    snap3_cmap_reg,
    snap3_floor_reg,
    snap3_cutoff2_reg,
    snap3_box_z_reg,
    snap3_box_y_reg,
    snap3_box_x_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      run_set_reg[0] <= {RUN_SET_W{1'b0}};
      run_set_reg[1] <= {RUN_SET_W{1'b0}};
    end else if (load_valid) begin
      run_set_reg[load_tag] <= run_set_value;
    end
  end

  assign needed_slots = snap3_needed_reg;
  assign run_set0     = run_set_reg[0];
  assign run_set1     = run_set_reg[1];

endmodule
