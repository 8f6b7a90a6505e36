// ============================================================================
// vmd_force_pipe.v : force pipeline with local i, energy and virial sums
// ============================================================================

module vmd_force_pipe (
    clk,
    rst_n,
    issue_valid,
    issue_meta,
    atom_rec,
    run_set0,
    run_set1,
    table_wr_valid,
    table_wr_slot,
    table_wr_seg,
    table_wr_data,
    type_wr_valid,
    type_wr_index,
    type_wr_data,
    j_valid,
    j_con,
    itot_valid,
    itot_ready,
    itot_con,
    part_energy,
    part_virial,
    part_clear,
    flag_clamp,
    flag_sat,
    group_sel,
    group_rd_clear,
    group_clear,
    group_value
);

  `include "vmd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Issued entry and its atom record
  input wire issue_valid;
  input wire [META_W-1:0] issue_meta;
  // Bits 111:104 of a record are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REC_W-1:0] atom_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RUN_SET_W-1:0] run_set0;
  input wire [RUN_SET_W-1:0] run_set1;

  // Table and type loads
  input wire table_wr_valid;
  input wire [SLOT_W-1:0] table_wr_slot;
  input wire [SEG_IDX_W-1:0] table_wr_seg;
  input wire [SEG_W-1:0] table_wr_data;
  input wire type_wr_valid;
  input wire [TYPE_IDX_W-1:0] type_wr_index;
  input wire [TYPE_ENTRY_W-1:0] type_wr_data;

  // Contributions
  output wire j_valid;
  output wire [CON_W-1:0] j_con;
  output wire itot_valid;
  input wire itot_ready;
  output wire [CON_W-1:0] itot_con;

  // Partial sums and flags
  output wire [ENERGY_W-1:0] part_energy;
  output wire [VIRIAL_N*ENERGY_W-1:0] part_virial;
  input wire part_clear;
  output wire flag_clamp;
  output wire flag_sat;

  // Group sums
  input wire [GROUP_SUM_W-1:0] group_sel;
  input wire group_rd_clear;
  input wire group_clear;
  output wire [ENERGY_W-1:0] group_value;

  // ==========================================================================
  // Stage plan
  // ==========================================================================
  // Stage k holds what its registers captured k cycles after the input cycle.
  // Stage 1 registers the input together with its i register, selects the run
  // set and starts the difference. The stage constants follow from the
  // latencies of the sub-modules, and the checker compares the sum with
  // PIPE_LAT of the shared include. The group sums branch off at the first
  // energy stage of the lane sum and are exact at GROUP_OUT, which the checker
  // compares with GROUP_LAT.
  localparam LANE_LAT = 11;
  localparam TYPE_LAT = 5;
  localparam CHARGE_LAT = 2;
  localparam KMUL_LAT = 4;
  localparam SCALAR_LAT = 3;
  localparam ENERGY_LAT = 4;
  localparam FORCE_LAT = 4;
  localparam JFORCE_LAT = 6;
  localparam VIRIAL_LAT = 4;
  localparam ISUM_LAT = 2;

  localparam GEOM_OUT = 1 + GEOM_LAT;
  localparam LANE_OUT = GEOM_OUT + LANE_LAT;
  localparam TYPE_IN = LANE_OUT - TYPE_LAT;
  localparam CHARGE_IN = LANE_OUT - CHARGE_LAT;
  localparam KMUL_OUT = LANE_OUT + KMUL_LAT;
  localparam SCALAR_OUT = KMUL_OUT + SCALAR_LAT;
  localparam ENERGY_OUT = KMUL_OUT + ENERGY_LAT;
  localparam FORCE_OUT = SCALAR_OUT + FORCE_LAT;
  localparam JFORCE_OUT = SCALAR_OUT + JFORCE_LAT;
  localparam VIRIAL_OUT = FORCE_OUT + VIRIAL_LAT;
  localparam LAT = VIRIAL_OUT + 1;
  localparam ISUM_IN = LAT - ISUM_LAT;
  localparam GROUP_IN = KMUL_OUT + 1;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDPARAM */
  localparam GROUP_OUT = GROUP_IN + 2;
  /* verilator lint_on UNUSEDPARAM */

  localparam D_W = DIST_LIMIT_LOG2;
  localparam M_W = FORCE_W - 1;
  localparam V_W = ENERGY_W - 1;
  localparam LANE_CTL_W = 7;
  localparam IREG_W = 3 * POS_W + TYPE_W + CHARGE_W + ATOM_W + ATOM_GROUP_W;

  // ==========================================================================
  // Stage 1: input, i registers and run set
  // ==========================================================================
  reg                    in_valid_reg;
  reg [      META_W-1:0] in_meta_reg;
  reg [     3*POS_W-1:0] in_pos_reg;
  reg [      TYPE_W-1:0] in_type_reg;
  reg [    CHARGE_W-1:0] in_charge_reg;
  reg [ATOM_GROUP_W-1:0] in_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= issue_valid;
    end
  end

  always @(posedge clk) begin
    in_meta_reg   <= issue_meta;
    in_pos_reg    <= atom_rec[REC_X_LSB+:3*POS_W];
    in_type_reg   <= atom_rec[REC_TYPE_LSB+:TYPE_W];
    in_charge_reg <= atom_rec[REC_CHARGE_LSB+:CHARGE_W];
    in_group_reg  <= atom_rec[REC_GROUP_LSB+:ATOM_GROUP_W];
  end

  wire entry_bubble = in_valid_reg && in_meta_reg[META_BUBBLE_BIT];
  wire entry_pair = in_valid_reg && !in_meta_reg[ENT_IS_I_BIT] && !in_meta_reg[META_BUBBLE_BIT];
  wire entry_end = entry_bubble || (entry_pair && in_meta_reg[META_LIST_END_BIT]);
  wire list_tag = in_meta_reg[ENT_LTAG_BIT];
  wire run_tag = in_meta_reg[ENT_RTAG_BIT];
  wire [CLASS_W-1:0] pair_class = in_meta_reg[ENT_CLASS_LSB+:CLASS_W];
  wire [ATOM_W-1:0] entry_atom = in_meta_reg[ENT_ATOM_LSB+:ATOM_W];

  wire [3*POS_W-1:0] rec_pos = in_pos_reg;
  wire [TYPE_W-1:0] rec_type = in_type_reg;
  wire [CHARGE_W-1:0] rec_charge = in_charge_reg;
  wire [ATOM_GROUP_W-1:0] rec_group = in_group_reg;

  // i registers, one per list tag, with their load strobes decoded at the
  // input
  wire issue_tag = issue_meta[ENT_LTAG_BIT];
  wire issue_i = issue_valid && issue_meta[ENT_IS_I_BIT];
  reg [1:0] ireg_load_reg;
  reg [IREG_W-1:0] ireg0_reg;
  reg [IREG_W-1:0] ireg1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ireg_load_reg <= 2'b00;
    end else begin
      ireg_load_reg <= {issue_i && issue_tag, issue_i && !issue_tag};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ireg0_reg <= {IREG_W{1'b0}};
      ireg1_reg <= {IREG_W{1'b0}};
    end else begin
      if (ireg_load_reg[0]) begin
        ireg0_reg <= {rec_group, entry_atom, rec_charge, rec_type, rec_pos};
      end
      if (ireg_load_reg[1]) begin
        ireg1_reg <= {rec_group, entry_atom, rec_charge, rec_type, rec_pos};
      end
    end
  end

  // The i register of an entry is selected in the cycle before stage 1, so
  // that the list tag does not steer the difference. An i entry of the same
  // tag in stage 1 is not in its register yet and is taken from the record.
  reg [IREG_W-1:0] ireg_sel_reg;
  always @(posedge clk) begin
    if (ireg_load_reg[issue_tag]) begin
      ireg_sel_reg <= {rec_group, entry_atom, rec_charge, rec_type, rec_pos};
    end else begin
      ireg_sel_reg <= issue_tag ? ireg1_reg : ireg0_reg;
    end
  end

  wire [      IREG_W-1:0] ireg = ireg_sel_reg;
  wire [     3*POS_W-1:0] i_pos = ireg[0+:3*POS_W];
  wire [      TYPE_W-1:0] i_type = ireg[3*POS_W+:TYPE_W];
  wire [    CHARGE_W-1:0] i_charge = ireg[3*POS_W+TYPE_W+:CHARGE_W];
  wire [      ATOM_W-1:0] i_atom = ireg[3*POS_W+TYPE_W+CHARGE_W+:ATOM_W];
  wire [ATOM_GROUP_W-1:0] i_group = ireg[3*POS_W+TYPE_W+CHARGE_W+ATOM_W+:ATOM_GROUP_W];

  // Run set of the pair. Class 3 never reaches a pair and turns every lane off.
  wire [   RUN_SET_W-1:0] run_set = run_tag ? run_set1 : run_set0;
  wire [      CMAP_W+7:0] cmap_wide = {8'd0, run_set[RUN_CMAP_LSB+:CMAP_W]};
  wire [  LANE_CTL_W-1:0] lane_ctl = cmap_wide[pair_class*8+:LANE_CTL_W];

  // Group pair of (min, max) of the two groups
  wire [ATOM_GROUP_W-1:0] group_low = (i_group < rec_group) ? i_group : rec_group;
  wire [ATOM_GROUP_W-1:0] group_high = (i_group < rec_group) ? rec_group : i_group;
  reg  [GROUP_PAIR_W-1:0] group_pair;
  always @(*) begin
    case ({
      group_low, group_high
    })
      4'b00_00: group_pair = 4'd0;
      4'b00_01: group_pair = 4'd1;
      4'b00_10: group_pair = 4'd2;
      4'b00_11: group_pair = 4'd3;
      4'b01_01: group_pair = 4'd4;
      4'b01_10: group_pair = 4'd5;
      4'b01_11: group_pair = 4'd6;
      4'b10_10: group_pair = 4'd7;
      4'b10_11: group_pair = 4'd8;
      default:  group_pair = 4'd9;
    endcase
  end

  wire       group_en = entry_pair && run_set[RUN_GROUPS_BIT];

  // ==========================================================================
  // Pair control down the pipeline
  // ==========================================================================
  // Control bits: pair, list end and list tag. They are reset, so a reset in
  // mid-traffic drops every entry in flight.
  wire [2:0] ctl_geom;
  wire [2:0] ctl_type;
  wire [2:0] ctl_energy;
  wire [2:0] ctl_isum;
  wire       ctl_virial;
  wire       ctl_out;

  vmd_pipe_delay #(
      .WIDTH (3),
      .STAGES(GEOM_OUT - 1),
      .RESET (1)
  ) u_ctl_geom (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({list_tag, entry_end, entry_pair}),
      .out_data(ctl_geom)
  );

  vmd_pipe_delay #(
      .WIDTH (3),
      .STAGES(TYPE_IN - GEOM_OUT),
      .RESET (1)
  ) u_ctl_type (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_geom),
      .out_data(ctl_type)
  );

  vmd_pipe_delay #(
      .WIDTH (3),
      .STAGES(ENERGY_OUT - TYPE_IN),
      .RESET (1)
  ) u_ctl_energy (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_type),
      .out_data(ctl_energy)
  );

  vmd_pipe_delay #(
      .WIDTH (3),
      .STAGES(ISUM_IN - ENERGY_OUT),
      .RESET (1)
  ) u_ctl_isum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_energy),
      .out_data(ctl_isum)
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(VIRIAL_OUT - ISUM_IN),
      .RESET (1)
  ) u_ctl_virial (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_isum[0]),
      .out_data(ctl_virial)
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(LAT - VIRIAL_OUT),
      .RESET (1)
  ) u_ctl_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_virial),
      .out_data(ctl_out)
  );

  // Pair data
  wire [LANE_CTL_W-1:0] lane_ctl_geom;
  wire [    TYPE_W-1:0] type_i_at;
  wire [    TYPE_W-1:0] type_j_at;
  wire [  NTYPES_W-1:0] ntypes_at;
  wire [  CHARGE_W-1:0] charge_i_at;
  wire [  CHARGE_W-1:0] charge_j_at;
  wire                  energy_en_at;
  wire                  virial_en_at;
  wire [    ATOM_W-1:0] i_atom_at;
  wire [    ATOM_W-1:0] j_atom_at;

  vmd_pipe_delay #(
      .WIDTH (LANE_CTL_W),
      .STAGES(GEOM_OUT - 1)
  ) u_lane_ctl_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (lane_ctl),
      .out_data(lane_ctl_geom)
  );

  vmd_pipe_delay #(
      .WIDTH (2 * TYPE_W + NTYPES_W),
      .STAGES(TYPE_IN - 1)
  ) u_type_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({i_type, rec_type, run_set[RUN_NTYPES_LSB+:NTYPES_W]}),
      .out_data({type_i_at, type_j_at, ntypes_at})
  );

  vmd_pipe_delay #(
      .WIDTH (2 * CHARGE_W),
      .STAGES(CHARGE_IN - 1)
  ) u_charge_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({i_charge, rec_charge}),
      .out_data({charge_i_at, charge_j_at})
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(ENERGY_OUT - 1)
  ) u_energy_en_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (run_set[RUN_ENERGY_BIT]),
      .out_data(energy_en_at)
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(VIRIAL_OUT - 1)
  ) u_virial_en_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (run_set[RUN_VIRIAL_BIT]),
      .out_data(virial_en_at)
  );

  // The group enable carries the pair bit, so it takes the reset of the
  // control bits.
  wire [GROUP_PAIR_W-1:0] group_pair_at;
  wire                    group_en_at;

  vmd_pipe_delay #(
      .WIDTH (GROUP_PAIR_W),
      .STAGES(GROUP_IN - 2)
  ) u_group_pair_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (group_pair),
      .out_data(group_pair_at)
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(GROUP_IN - 2),
      .RESET (1)
  ) u_group_en_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (group_en),
      .out_data(group_en_at)
  );

  vmd_pipe_delay #(
      .WIDTH (ATOM_W),
      .STAGES(ISUM_IN - 1)
  ) u_i_atom_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (i_atom),
      .out_data(i_atom_at)
  );

  vmd_pipe_delay #(
      .WIDTH (ATOM_W),
      .STAGES(LAT - 1)
  ) u_j_atom_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (entry_atom),
      .out_data(j_atom_at)
  );

  // ==========================================================================
  // Geometry and segment
  // ==========================================================================
  wire                  in_cutoff;
  wire                  clamp;
  wire [ SEG_IDX_W-1:0] seg;
  wire [HORNER_T_W-1:0] frac;
  wire [     3*D_W-1:0] dist_geom;
  wire [           2:0] sign_geom;

  vmd_pipe_geom u_geom (
      .clk      (clk),
      .pos_i    (i_pos),
      .pos_j    (rec_pos),
      .box      (run_set[RUN_BOX_X_LSB+:3*POS_W]),
      .tilt     (run_set[RUN_TILT_LSB+:3*POS_W]),
      .cutoff2  (run_set[RUN_CUTOFF2_LSB+:R2_W]),
      .floor2   (run_set[RUN_FLOOR_LSB+:R2_W]),
      .top      (run_set[RUN_TOP_LSB+:RUN_TOP_W]),
      .in_cutoff(in_cutoff),
      .clamp    (clamp),
      .seg      (seg),
      .frac     (frac),
      .distance (dist_geom),
      .sign     (sign_geom)
  );

  // ==========================================================================
  // Kernel lanes
  // ==========================================================================
  wire                  lookup = ctl_geom[0] && in_cutoff;
  wire [3*HORNER_W-1:0] lane_force_h;
  wire [ 3*SHIFT_W-1:0] lane_force_shift;
  wire [3*HORNER_W-1:0] lane_energy_h;
  wire [ 3*SHIFT_W-1:0] lane_energy_shift;

  // Dispersion, slots 0 and 4
  vmd_kernel_lane #(
      .SEL_W(1)
  ) u_lane_disp (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (table_wr_valid && table_wr_slot[1:0] == 2'd0),
      .wr_addr     ({table_wr_slot[2], table_wr_seg}),
      .wr_data     (table_wr_data),
      .rd_en       (lookup && lane_ctl_geom[CMAP_DISP_ON]),
      .rd_sel      (lane_ctl_geom[CMAP_DISP_SEL]),
      .rd_seg      (seg),
      .rd_frac     (frac),
      .force_h     (lane_force_h[0*HORNER_W+:HORNER_W]),
      .force_shift (lane_force_shift[0*SHIFT_W+:SHIFT_W]),
      .energy_h    (lane_energy_h[0*HORNER_W+:HORNER_W]),
      .energy_shift(lane_energy_shift[0*SHIFT_W+:SHIFT_W])
  );

  // Repulsion, slots 1 and 5
  vmd_kernel_lane #(
      .SEL_W(1)
  ) u_lane_rep (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (table_wr_valid && table_wr_slot[1:0] == 2'd1),
      .wr_addr     ({table_wr_slot[2], table_wr_seg}),
      .wr_data     (table_wr_data),
      .rd_en       (lookup && lane_ctl_geom[CMAP_REP_ON]),
      .rd_sel      (lane_ctl_geom[CMAP_REP_SEL]),
      .rd_seg      (seg),
      .rd_frac     (frac),
      .force_h     (lane_force_h[1*HORNER_W+:HORNER_W]),
      .force_shift (lane_force_shift[1*SHIFT_W+:SHIFT_W]),
      .energy_h    (lane_energy_h[1*HORNER_W+:HORNER_W]),
      .energy_shift(lane_energy_shift[1*SHIFT_W+:SHIFT_W])
  );

  // Electrostatic, slots 2, 3, 6 and 7
  vmd_kernel_lane #(
      .SEL_W(2)
  ) u_lane_elec (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (table_wr_valid && table_wr_slot[1]),
      .wr_addr     ({table_wr_slot[2], table_wr_slot[0], table_wr_seg}),
      .wr_data     (table_wr_data),
      .rd_en       (lookup && lane_ctl_geom[CMAP_ELEC_ON]),
      .rd_sel      (lane_ctl_geom[CMAP_ELEC_SEL+:2]),
      .rd_seg      (seg),
      .rd_frac     (frac),
      .force_h     (lane_force_h[2*HORNER_W+:HORNER_W]),
      .force_shift (lane_force_shift[2*SHIFT_W+:SHIFT_W]),
      .energy_h    (lane_energy_h[2*HORNER_W+:HORNER_W]),
      .energy_shift(lane_energy_shift[2*SHIFT_W+:SHIFT_W])
  );

  // ==========================================================================
  // Lane coefficients
  // ==========================================================================
  wire [COEF_K_W-1:0] coef_c6;
  wire [COEF_K_W-1:0] coef_c12;

  vmd_type_table u_type_table (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (type_wr_valid),
      .wr_index(type_wr_index),
      .wr_data (type_wr_data),
      .rd_en   (ctl_type[0]),
      .type_a  (type_i_at),
      .type_b  (type_j_at),
      .ntypes  (ntypes_at),
      .c6      (coef_c6),
      .c12     (coef_c12)
  );

  // qi x qj from unsigned halves less 2^16 times the sign corrections
  wire [CHARGE_W-1:0] charge_corr = (charge_i_at[CHARGE_W-1] ? charge_j_at : {CHARGE_W{1'b0}}) +
      (charge_j_at[CHARGE_W-1] ? charge_i_at : {CHARGE_W{1'b0}});
  reg [COEF_K_W-1:0] charge_prod_reg;
  reg [CHARGE_W-1:0] charge_corr_reg;
  reg [COEF_K_W-1:0] coef_charge_reg;
  always @(posedge clk) begin
    charge_prod_reg <= charge_i_at * charge_j_at;
    charge_corr_reg <= charge_corr;
    coef_charge_reg <= {
      charge_prod_reg[COEF_K_W-1:CHARGE_W] - charge_corr_reg, charge_prod_reg[CHARGE_W-1:0]
    };
  end

  // ==========================================================================
  // Lane products
  // ==========================================================================
  wire [3*COEF_K_W-1:0] lane_coef = {coef_charge_reg, coef_c12, coef_c6};
  wire [3*SCALAR_W-1:0] lane_force;
  wire [           2:0] lane_saturated;
  wire [3*ENERGY_W-1:0] lane_energy;
  wire [           2:0] energy_saturated;

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      vmd_pipe_kmul #(
          .OUT_W(SCALAR_W)
      ) u_force_mul (
          .clk      (clk),
          .value    (lane_force_h[lane*HORNER_W+:HORNER_W]),
          .coef     (lane_coef[lane*COEF_K_W+:COEF_K_W]),
          .shift    (lane_force_shift[lane*SHIFT_W+:SHIFT_W]),
          .product  (lane_force[lane*SCALAR_W+:SCALAR_W]),
          .saturated(lane_saturated[lane])
      );

      vmd_pipe_kmul #(
          .OUT_W(ENERGY_W)
      ) u_energy_mul (
          .clk      (clk),
          .value    (lane_energy_h[lane*HORNER_W+:HORNER_W]),
          .coef     (lane_coef[lane*COEF_K_W+:COEF_K_W]),
          .shift    (lane_energy_shift[lane*SHIFT_W+:SHIFT_W]),
          .product  (lane_energy[lane*ENERGY_W+:ENERGY_W]),
          .saturated(energy_saturated[lane])
      );
    end
  endgenerate

  wire [  SCALAR_W-1:0] scalar;
  wire [  SCALAR_W-2:0] scalar_ones;
  wire                  scalar_saturated;
  wire [  ENERGY_W-1:0] energy;
  wire [ENERGY_W/2-1:0] lj_energy_low;
  wire [ENERGY_W/2-1:0] lj_energy_high;
  wire [ENERGY_W/2-1:0] coulomb_energy_low;
  wire [ENERGY_W/2-1:0] coulomb_energy_high;

  vmd_pipe_lanesum u_lanesum (
      .clk                (clk),
      .lane_force         (lane_force),
      .lane_saturated     (lane_saturated),
      .lane_energy        (lane_energy),
      .scalar             (scalar),
      .scalar_ones        (scalar_ones),
      .scalar_saturated   (scalar_saturated),
      .energy             (energy),
      .lj_energy_low      (lj_energy_low),
      .lj_energy_high     (lj_energy_high),
      .coulomb_energy_low (coulomb_energy_low),
      .coulomb_energy_high(coulomb_energy_high)
  );

  // ==========================================================================
  // Group sums
  // ==========================================================================
  // The pair's one-hot group pair is registered beside the low halves, so
  // the slice loops select and decode from a register.
  reg [GROUP_PAIRS-1:0] group_add_reg;
  integer g;
  always @(posedge clk) begin
    if (!rst_n) begin
      group_add_reg <= {GROUP_PAIRS{1'b0}};
    end else begin
      for (g = 0; g < GROUP_PAIRS; g = g + 1) begin
        group_add_reg[g] <= group_en_at && group_pair_at == g[GROUP_PAIR_W-1:0];
      end
    end
  end

  vmd_pipe_groups u_groups (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_pair      (group_add_reg),
      .lj_low        (lj_energy_low),
      .coulomb_low   (coulomb_energy_low),
      .lj_high       (lj_energy_high),
      .coulomb_high  (coulomb_energy_high),
      .group_sel     (group_sel),
      .group_rd_clear(group_rd_clear),
      .group_clear   (group_clear),
      .group_value   (group_value)
  );

  // ==========================================================================
  // Force and virial
  // ==========================================================================
  wire [3*D_W-1:0] dist_force;
  wire [      2:0] sign_force;
  wire [3*D_W-1:0] dist_virial;
  wire [      2:0] sign_virial;

  vmd_pipe_delay #(
      .WIDTH (3 * D_W + 3),
      .STAGES(SCALAR_OUT - GEOM_OUT)
  ) u_dist_force_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({dist_geom, sign_geom}),
      .out_data({dist_force, sign_force})
  );

  vmd_pipe_delay #(
      .WIDTH (3 * D_W + 3),
      .STAGES(FORCE_OUT - SCALAR_OUT)
  ) u_dist_virial_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({dist_force, sign_force}),
      .out_data({dist_virial, sign_virial})
  );

  wire [    3*M_W-1:0] magnitude;
  wire [          2:0] saturated;
  wire [          2:0] negative;
  wire [3*FORCE_W-1:0] j_force;

  vmd_pipe_force u_force (
      .clk             (clk),
      .scalar          (scalar),
      .scalar_ones     (scalar_ones),
      .scalar_saturated(scalar_saturated),
      .distance        (dist_force),
      .sign            (sign_force),
      .magnitude       (magnitude),
      .saturated       (saturated),
      .negative        (negative),
      .j_force         (j_force)
  );

  wire [VIRIAL_N*V_W-1:0] virial;
  wire [VIRIAL_N-1:0] virial_neg;

  vmd_pipe_virial u_virial (
      .clk      (clk),
      .distance (dist_virial),
      .magnitude(magnitude),
      .sign     (sign_virial),
      .negative (negative),
      .value    (virial),
      .value_neg(virial_neg)
  );

  // ==========================================================================
  // Energy and virial sums
  // ==========================================================================
  vmd_pipe_acc64 u_energy_acc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (part_clear),
      .add      (ctl_energy[0] && energy_en_at),
      .add_neg  (1'b0),
      .add_value(energy),
      .sum      (part_energy)
  );

  genvar v;
  generate
    for (v = 0; v < VIRIAL_N; v = v + 1) begin : g_virial_acc
      vmd_pipe_acc64 u_virial_acc (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (part_clear),
          .add      (ctl_virial && virial_en_at),
          .add_neg  (virial_neg[v]),
          .add_value({1'b0, virial[v*V_W+:V_W]}),
          .sum      (part_virial[v*ENERGY_W+:ENERGY_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Local i sums and i totals
  // ==========================================================================
  wire [3*M_W-1:0] magnitude_isum;
  wire [      2:0] saturated_isum;
  wire [      2:0] negative_isum;

  vmd_pipe_delay #(
      .WIDTH (3 * M_W + 6),
      .STAGES(ISUM_IN - FORCE_OUT)
  ) u_isum_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({magnitude, saturated, negative}),
      .out_data({magnitude_isum, saturated_isum, negative_isum})
  );

  wire             itot_push;
  wire [CON_W-1:0] itot_push_con;
  // FIFO status is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire             itot_fifo_ready;
  wire [      2:0] itot_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_pipe_isum u_isum (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_pair   (ctl_isum[0]),
      .in_end    (ctl_isum[1]),
      .in_tag    (ctl_isum[2]),
      .in_atom   (i_atom_at),
      .magnitude (magnitude_isum),
      .negative  (negative_isum),
      .saturated (saturated_isum),
      .push_valid(itot_push),
      .push_con  (itot_push_con)
  );

  // The scheduler's open-list limit keeps this FIFO from overflowing.
  vmd_fifo #(
      .WIDTH(CON_W),
      .DEPTH(ITOT_DEPTH),
      .CNT_W(3)
  ) u_itot_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (itot_push),
      .in_ready (itot_fifo_ready),
      .in_data  (itot_push_con),
      .out_valid(itot_valid),
      .out_ready(itot_ready),
      .out_data (itot_con),
      .count    (itot_count)
  );

  // ==========================================================================
  // j contribution and flags
  // ==========================================================================
  wire [3*FORCE_W-1:0] j_force_out;
  wire [          2:0] saturated_out;
  wire                 clamp_out;

  vmd_pipe_delay #(
      .WIDTH (3 * FORCE_W),
      .STAGES(LAT - JFORCE_OUT)
  ) u_j_force_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (j_force),
      .out_data(j_force_out)
  );

  vmd_pipe_delay #(
      .WIDTH (3),
      .STAGES(LAT - FORCE_OUT)
  ) u_sat_out_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (saturated),
      .out_data(saturated_out)
  );

  vmd_pipe_delay #(
      .WIDTH (1),
      .STAGES(LAT - GEOM_OUT)
  ) u_clamp_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (clamp),
      .out_data(clamp_out)
  );

  assign j_valid    = ctl_out;
  assign j_con      = {saturated_out, j_force_out, j_atom_at};
  assign flag_clamp = ctl_out && clamp_out;
  assign flag_sat   = ctl_out && (|saturated_out);

endmodule
