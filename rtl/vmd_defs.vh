// ============================================================================
// vmd_defs.vh : shared widths, fields, codes and encodings
// ============================================================================
// Included inside module bodies, so every name is a localparam.

// ----------------------------------------------------------------------------
// Atoms and banks
// ----------------------------------------------------------------------------
localparam ATOM_W          = 14;
localparam ATOM_CNT_W      = 15;
localparam ROW_W           = 9;
localparam ROWS_PER_BANK   = 512;
localparam POS_W           = 32;
localparam TYPE_W          = 6;
localparam CHARGE_W        = 16;
localparam REC_W           = 128;
localparam REC_X_LSB       = 0;
localparam REC_Y_LSB       = 32;
localparam REC_Z_LSB       = 64;
localparam REC_TYPE_LSB    = 96;
localparam REC_CHARGE_LSB  = 112;
localparam REC_GROUP_LSB   = 102;
localparam ATOM_GROUP_W    = 2;
localparam RECS_PER_BEAT   = 4;

// ----------------------------------------------------------------------------
// AXI
// ----------------------------------------------------------------------------
localparam AXIL_ADDR_W     = 12;
localparam AXIL_DATA_W     = 32;
localparam ADDR_W          = 64;
localparam BEAT_W          = 512;
localparam STRB_W          = 64;
localparam BEAT_BYTES_LOG2 = 6;
localparam AXI_ID_W        = 4;
localparam AXI_LEN_W       = 8;
localparam AXI_RESP_OKAY   = 2'b00;
localparam AXI_RESP_SLVERR = 2'b10;
localparam AXI_RESP_DECERR = 2'b11;
localparam AXI_BURST_INCR  = 2'b01;
localparam AXI_SIZE_BEAT   = 3'd6;
localparam AXI_CACHE_MODIFIABLE = 4'b0011;
localparam READ_SLOTS      = 16;
localparam SLOT_BEATS      = 16;
localparam JOB_BEATS_W     = 24;
localparam LIST_TAG_W      = 4;

// ----------------------------------------------------------------------------
// Descriptors
// ----------------------------------------------------------------------------
localparam DESC_W          = 256;
localparam DESC_BYTES_LOG2 = 5;
localparam RING_IDX_W      = 16;
localparam RING_SIZE_W     = 17;
localparam DESC_OPCODE_LSB = 0;
localparam DESC_OPCODE_W   = 8;
localparam DESC_IRQ_BIT    = 8;
localparam DESC_CLEAR_BIT  = 9;
localparam DESC_ENERGY_BIT = 10;
localparam DESC_VIRIAL_BIT = 11;
localparam DESC_ARG_LSB    = 16;
localparam DESC_ARG_W      = 7;
localparam DESC_COUNT_LSB  = 32;
localparam DESC_COUNT_W    = 32;
localparam DESC_ADDR_LSB   = 64;
localparam DESC_NPAIRS_LSB = 128;
localparam DESC_NPAIRS_W   = 32;
localparam DESC_FIRST_LSB  = 128;
localparam DESC_FIRST_W    = 32;
localparam DESC_INDEX_LSB  = 192;
localparam DESC_CELL_LSB   = 128;
localparam DESC_EXCL_LSB   = 192;
localparam DESC_EXCL_BIT   = 12;
localparam DESC_BUILT_BIT  = 12;
localparam DESC_GROUPS_BIT = 13;

localparam OP_LOAD_ATOMS   = 8'h01;
localparam OP_LOAD_TABLE   = 8'h02;
localparam OP_LOAD_TYPES   = 8'h03;
localparam OP_RUN_PAIRS    = 8'h04;
localparam OP_STORE_FORCES = 8'h05;
localparam OP_FENCE        = 8'h06;
localparam OP_EXPORT_FORCES = 8'h07;
localparam OP_IMPORT_FORCES = 8'h08;
localparam OP_BUILD_LIST   = 8'h09;
localparam OP_SPREAD_CHARGES = 8'h0A;
localparam OP_STORE_GROUPS = 8'h0B;

// ----------------------------------------------------------------------------
// Error causes
// ----------------------------------------------------------------------------
localparam CAUSE_W           = 4;
localparam CAUSE_NONE        = 4'd0;
localparam CAUSE_BAD_OPCODE  = 4'd1;
localparam CAUSE_RESERVED    = 4'd2;
localparam CAUSE_MISALIGNED  = 4'd3;
localparam CAUSE_RANGE       = 4'd4;
localparam CAUSE_NOT_LOADED  = 4'd5;
localparam CAUSE_INDEX       = 4'd6;
localparam CAUSE_LIST_FORMAT = 4'd7;
localparam CAUSE_LIST_COUNT  = 4'd8;
localparam CAUSE_AXI_READ    = 4'd9;
localparam CAUSE_AXI_WRITE   = 4'd10;
localparam CAUSE_LIST_FULL   = 4'd11;

// ----------------------------------------------------------------------------
// Neighbor list words and j FIFO entries
// ----------------------------------------------------------------------------
localparam LIST_WORD_W     = 16;
localparam WORDS_PER_BEAT  = 32;
localparam CLASS_W         = 2;
localparam CLASS_NORMAL    = 2'd0;
localparam CLASS_EXCLUDED  = 2'd1;
localparam CLASS_SCALED14  = 2'd2;
localparam CLASS_HEADER    = 2'd3;
localparam LW_CLASS_LSB    = 14;

localparam ENT_ATOM_LSB    = 0;
localparam ENT_CLASS_LSB   = 14;
localparam ENT_IS_I_BIT    = 16;
localparam ENT_LAST_BIT    = 17;
localparam ENT_LTAG_BIT    = 18;
localparam ENT_RTAG_BIT    = 19;
localparam ENT_W           = 20;

localparam JFIFO_DEPTH     = 256;
localparam JFIFO_CNT_W     = 9;
localparam JFIFO_WR_MAX    = 32;
localparam WINDOW          = 8;
localparam POP_W           = 4;

// Issue metadata from the scheduler to a pipeline. ENT_LAST_BIT becomes the
// list-end mark, which the scheduler sets on the last-issued entry of a list.
localparam META_LIST_END_BIT = 17;
localparam META_BUBBLE_BIT   = 20;
localparam META_W            = 21;

// ----------------------------------------------------------------------------
// Scatter credits and queues
// ----------------------------------------------------------------------------
localparam CREDITS         = 4;
localparam CREDIT_W        = 3;
localparam SCATTER_QDEPTH  = CREDITS + 2;
localparam ITOT_DEPTH      = 4;

// ----------------------------------------------------------------------------
// Kernel tables and type table
// ----------------------------------------------------------------------------
localparam SLOTS           = 8;
localparam SLOT_W          = 3;
localparam SEGS            = 256;
localparam SEG_IDX_W       = 8;
localparam SEG_W           = 256;
localparam CUBIC_W         = 128;
localparam COEF_W          = 28;
localparam COEF0_LSB       = 0;
localparam COEF1_LSB       = 28;
localparam COEF2_LSB       = 56;
localparam COEF3_LSB       = 84;
localparam SHIFT_LSB       = 112;
localparam SHIFT_W         = 6;
localparam HORNER_T_W      = 16;
localparam HORNER_W        = 32;
localparam OCTAVES         = 8;
localparam SEGS_PER_OCTAVE = 32;

localparam TYPES_MAX       = 64;
localparam NTYPES_W        = 7;
localparam TYPE_IDX_W      = 12;
localparam TYPE_ENTRIES    = 2080;
localparam TYPE_ENTRY_W    = 64;
localparam TYPE_C6_LSB     = 0;
localparam TYPE_C12_LSB    = 32;
localparam COEF_K_W        = 32;

// Class-map byte per class
localparam CMAP_W          = 24;
localparam CMAP_DISP_ON    = 0;
localparam CMAP_DISP_SEL   = 1;
localparam CMAP_REP_ON     = 2;
localparam CMAP_REP_SEL    = 3;
localparam CMAP_ELEC_ON    = 4;
localparam CMAP_ELEC_SEL   = 5;
localparam CMAP_RESET      = 24'h5F3015;

// ----------------------------------------------------------------------------
// Arithmetic formats
// ----------------------------------------------------------------------------
localparam DIST_W          = 32;
localparam DIST_LIMIT_LOG2 = 28;
localparam R2_W            = 32;
localparam SCALAR_W        = 40;
localparam FORCE_W         = 48;
localparam ENERGY_W        = 64;
localparam VIRIAL_N        = 6;
localparam FORCE_SHIFT     = 20;
localparam VIRIAL_SHIFT    = 12;
localparam FLAGS_W         = 3;

// Contribution: atom, three force components and their overflow flags
localparam CON_ATOM_LSB    = 0;
localparam CON_FX_LSB      = 14;
localparam CON_FY_LSB      = 62;
localparam CON_FZ_LSB      = 110;
localparam CON_FLAGS_LSB   = 158;
localparam CON_W           = 161;

// Accumulator row: three components, then three overflow bits
localparam ACC_W           = 147;

// ----------------------------------------------------------------------------
// Run register set, sampled when a RUN_PAIRS starts
// ----------------------------------------------------------------------------
localparam RUN_BOX_X_LSB   = 0;
localparam RUN_BOX_Y_LSB   = 32;
localparam RUN_BOX_Z_LSB   = 64;
localparam RUN_CUTOFF2_LSB = 96;
localparam RUN_FLOOR_LSB   = 128;
localparam RUN_CMAP_LSB    = 160;
localparam RUN_ENERGY_BIT  = 184;
localparam RUN_VIRIAL_BIT  = 185;
localparam RUN_TOP_LSB     = 186;
localparam RUN_TOP_W       = 6;
localparam RUN_NTYPES_LSB  = 192;
localparam RUN_TILT_LSB    = 199;
localparam RUN_BOX_BX_LSB  = 199;
localparam RUN_BOX_CX_LSB  = 231;
localparam RUN_BOX_CY_LSB  = 263;
localparam RUN_GROUPS_BIT  = 295;
localparam RUN_SET_W       = 296;

// ----------------------------------------------------------------------------
// Latencies
// ----------------------------------------------------------------------------
// Gather grant to record at the pipeline input, and pipeline input to its
// j contribution. The scheduler delays its issue metadata by GATHER_LAT.
// GEOM_LAT runs from the geometry's inputs to its segment index, and the
// force pipeline's stage plan adds the later sub-modules to reach PIPE_LAT.
// GROUP_LAT runs from the pipeline input to a pair's energies being exact in
// the group sums.
localparam GATHER_LAT      = 2;
localparam GEOM_LAT        = 16;
localparam PIPE_LAT        = 44;
localparam GROUP_LAT       = 35;

// ----------------------------------------------------------------------------
// Store stream and trailer
// ----------------------------------------------------------------------------
localparam RECORD_W        = 256;
localparam TRAILER_W       = 512;

// ----------------------------------------------------------------------------
// Group sums: ten group pairs, each a Lennard-Jones and a Coulomb sum
// ----------------------------------------------------------------------------
// Sum s is the Lennard-Jones sum of group pair s / 2 when s is even and its
// Coulomb sum when s is odd, which is also its place in the stored beats.
localparam ATOM_GROUPS     = 4;
localparam GROUP_PAIRS     = 10;
localparam GROUP_PAIR_W    = 4;
localparam GROUP_SUMS      = 20;
localparam GROUP_SUM_W     = 5;
localparam GROUP_BEATS     = 3;
localparam SUMS_PER_BEAT   = 8;

// ----------------------------------------------------------------------------
// Halo import: index words and force records
// ----------------------------------------------------------------------------
localparam IMPORT_COUNT_W  = 17;
localparam IMPORT_COUNT_MAX = 65536;
localparam IDX_WORD_W      = 16;
localparam IDX_FLAGS_LSB   = 14;
localparam IDX_WORDS_PER_BEAT = 32;
localparam FRECS_PER_BEAT  = 2;
localparam FREC_FX_LSB     = 0;
localparam FREC_FY_LSB     = 64;
localparam FREC_FZ_LSB     = 128;
localparam FREC_FLAGS_LSB  = 192;

// ----------------------------------------------------------------------------
// List builder: grid, cell table, exclusion rows, filter and lists
// ----------------------------------------------------------------------------
localparam GRID_DIM_W      = 7;
localparam GRID_DIM_MAX    = 64;
localparam GRID_AXIS_W     = 6;
localparam CELLS_MAX       = 4096;
localparam CELL_IDX_W      = 12;
localparam CELL_CNT_W      = 13;
localparam CELL_W          = 32;
localparam CELL_FIRST_LSB  = 0;
localparam CELL_COUNT_LSB  = 16;
localparam CELLS_PER_BEAT  = 16;
localparam REACH_W         = 2;
localparam SHELL_ROWS_MAX  = 13;
localparam EXCL_WORDS      = 32;
localparam LB_LIST_MAX     = 256;
localparam LB_LIST_WORDS   = 258;
localparam LB_OUT_BEATS    = 16;
localparam FILT_W          = 16;
localparam FILT_TERM_SHIFT = 3;
localparam FILT_DIST_SHIFT = 12;
localparam FILT_R2_SHIFT   = 2;
localparam FILT_CUT_BIAS   = 8;
localparam FILT_LAT        = 9;

// Chunk tag, from the walker through the filter to the packer
localparam LB_LEN_W        = 6;
localparam LB_TAG_I_LSB    = 0;
localparam LB_TAG_FIRST_BIT = 14;
localparam LB_TAG_LAST_BIT = 15;
localparam LB_TAG_END_BIT  = 16;
localparam LB_TAG_A_START_LSB = 17;
localparam LB_TAG_A_LEN_LSB = 31;
localparam LB_TAG_B_START_LSB = 37;
localparam LB_TAG_B_LEN_LSB = 51;
localparam LB_TAG_W        = 57;
localparam LB_CREDITS      = 32;

// Grid register fields
localparam GRID_NX_LSB     = 0;
localparam GRID_NY_LSB     = 8;
localparam GRID_NZ_LSB     = 16;
localparam GRID_REACH_LSB  = 0;
localparam GRID_PERIODIC_LSB = 8;
localparam HOME_X_LSB      = 0;
localparam HOME_Y_LSB      = 8;
localparam HOME_Z_LSB      = 16;
localparam GRID_SIZE_RESET = 32'h00010101;
localparam GRID_CTRL_RESET = 32'h00000001;
localparam LIST_CUTOFF2_RESET = 32'h00A3D70A;

// ----------------------------------------------------------------------------
// Charge spreading: grid register, weights, beats and tuser
// ----------------------------------------------------------------------------
localparam SPREAD_K_W       = 10;
localparam SPREAD_K_MIN     = 8;
localparam SPREAD_K_MAX     = 512;
localparam SPREAD_GRID_W    = 30;
localparam SPREAD_KX_LSB    = 0;
localparam SPREAD_KY_LSB    = 10;
localparam SPREAD_KZ_LSB    = 20;
localparam SPREAD_GRID_RESET = 32'h02008020;
localparam SPREAD_T_W       = 16;
localparam SPREAD_WEIGHT_W  = 16;
localparam SPREAD_ORDER     = 4;
localparam SPREAD_IDX_W     = 9;
localparam SPREAD_VAL_W     = 32;
localparam SPREAD_VALS      = 16;
localparam SPREAD_INDEX_W   = 27;
localparam SPREAD_TUSER_W   = 28;
localparam SPREAD_TU_X_LSB  = 0;
localparam SPREAD_TU_Y_LSB  = 9;
localparam SPREAD_TU_Z_LSB  = 18;
localparam SPREAD_TU_ABORT_BIT = 27;
localparam SPREAD_WINDOW    = 8;

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
localparam REG_ID           = 12'h000;
localparam REG_BUILD        = 12'h004;
localparam REG_CTRL         = 12'h008;
localparam REG_STATUS       = 12'h00C;
localparam REG_RING_BASE_LO = 12'h010;
localparam REG_RING_BASE_HI = 12'h014;
localparam REG_RING_SIZE    = 12'h018;
localparam REG_RING_HEAD    = 12'h01C;
localparam REG_RING_TAIL    = 12'h020;
localparam REG_COMPLETED    = 12'h024;
localparam REG_IRQ_STATUS   = 12'h028;
localparam REG_IRQ_ENABLE   = 12'h02C;
localparam REG_ERR_CAUSE    = 12'h030;
localparam REG_ERR_ADDR_LO  = 12'h034;
localparam REG_ERR_ADDR_HI  = 12'h038;
localparam REG_RUNS_STARTED = 12'h03C;
localparam REG_BOX_X        = 12'h040;
localparam REG_BOX_Y        = 12'h044;
localparam REG_BOX_Z        = 12'h048;
localparam REG_CUTOFF2      = 12'h04C;
localparam REG_FLOOR2       = 12'h050;
localparam REG_CLASS_MAP    = 12'h054;
localparam REG_FLAGS        = 12'h058;
localparam REG_LOADED       = 12'h05C;
localparam REG_ATOM_COUNT   = 12'h060;
localparam REG_CNT_CTRL     = 12'h080;
localparam REG_CNT_BUSY     = 12'h084;
localparam REG_CNT_RUN      = 12'h088;
localparam REG_CNT_ISSUE    = 12'h08C;
localparam REG_CNT_STALL_BANK   = 12'h090;
localparam REG_CNT_STALL_EMPTY  = 12'h094;
localparam REG_CNT_STALL_CREDIT = 12'h098;
localparam REG_CNT_GAP_MAX  = 12'h09C;
localparam REG_ENERGY_LO    = 12'h0A0;
localparam REG_ENERGY_HI    = 12'h0A4;
localparam REG_BOX_BX       = 12'h0B0;
localparam REG_BOX_CX       = 12'h0B4;
localparam REG_BOX_CY       = 12'h0B8;
localparam REG_GRID_SIZE    = 12'h0C0;
localparam REG_GRID_CTRL    = 12'h0C4;
localparam REG_HOME_LO      = 12'h0C8;
localparam REG_HOME_HI      = 12'h0CC;
localparam REG_LIST_CUTOFF2 = 12'h0D0;
localparam REG_LIST_NLISTS  = 12'h0D4;
localparam REG_LIST_NPAIRS  = 12'h0D8;
localparam REG_SPREAD_GRID  = 12'h0E0;
localparam REG_SPREAD_STALL = 12'h0E4;

localparam ID_VALUE         = 32'h564D4401;
localparam CUTOFF2_RESET    = 32'h00A3D70A;

localparam IRQ_FENCE_BIT    = 0;
localparam IRQ_ERROR_BIT    = 1;
localparam IRQ_ABORT_BIT    = 2;
localparam IRQ_W            = 3;

localparam LOADED_ATOMS_BIT = 0;
localparam LOADED_TYPES_BIT = 1;
localparam LOADED_LIST_BIT  = 2;
localparam LOADED_SLOT_LSB  = 8;
localparam LOADED_NTYPES_LSB = 16;
