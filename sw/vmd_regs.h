/* ============================================================================
 * vmd_regs.h : registers, descriptors and codes for firmware
 * ============================================================================ */

#ifndef VMD_REGS_H
#define VMD_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define VMD_REG_ID                0x000u
#define VMD_REG_BUILD             0x004u
#define VMD_REG_CTRL              0x008u
#define VMD_REG_STATUS            0x00Cu
#define VMD_REG_RING_BASE_LO      0x010u
#define VMD_REG_RING_BASE_HI      0x014u
#define VMD_REG_RING_SIZE         0x018u
#define VMD_REG_RING_HEAD         0x01Cu
#define VMD_REG_RING_TAIL         0x020u
#define VMD_REG_COMPLETED         0x024u
#define VMD_REG_IRQ_STATUS        0x028u
#define VMD_REG_IRQ_ENABLE        0x02Cu
#define VMD_REG_ERR_CAUSE         0x030u
#define VMD_REG_ERR_ADDR_LO       0x034u
#define VMD_REG_ERR_ADDR_HI       0x038u
#define VMD_REG_RUNS_STARTED      0x03Cu
#define VMD_REG_BOX_X             0x040u
#define VMD_REG_BOX_Y             0x044u
#define VMD_REG_BOX_Z             0x048u
#define VMD_REG_CUTOFF2           0x04Cu
#define VMD_REG_FLOOR2            0x050u
#define VMD_REG_CLASS_MAP         0x054u
#define VMD_REG_FLAGS             0x058u
#define VMD_REG_LOADED            0x05Cu
#define VMD_REG_ATOM_COUNT        0x060u
#define VMD_REG_CNT_CTRL          0x080u
#define VMD_REG_CNT_BUSY          0x084u
#define VMD_REG_CNT_RUN           0x088u
#define VMD_REG_CNT_ISSUE         0x08Cu
#define VMD_REG_CNT_STALL_BANK    0x090u
#define VMD_REG_CNT_STALL_EMPTY   0x094u
#define VMD_REG_CNT_STALL_CREDIT  0x098u
#define VMD_REG_CNT_GAP_MAX       0x09Cu
#define VMD_REG_ENERGY_LO         0x0A0u
#define VMD_REG_ENERGY_HI         0x0A4u
#define VMD_REG_BOX_BX            0x0B0u
#define VMD_REG_BOX_CX            0x0B4u
#define VMD_REG_BOX_CY            0x0B8u
#define VMD_REG_GRID_SIZE         0x0C0u
#define VMD_REG_GRID_CTRL         0x0C4u
#define VMD_REG_HOME_LO           0x0C8u
#define VMD_REG_HOME_HI           0x0CCu
#define VMD_REG_LIST_CUTOFF2      0x0D0u
#define VMD_REG_LIST_NLISTS       0x0D4u
#define VMD_REG_LIST_NPAIRS       0x0D8u
#define VMD_REG_SPREAD_GRID       0x0E0u
#define VMD_REG_SPREAD_STALL      0x0E4u

/* ----------------------------------------------------------------------------
 * Reset and fixed values
 * ---------------------------------------------------------------------------- */
#define VMD_ID_VALUE              0x564D4401u
#define VMD_CUTOFF2_RESET         0x00A3D70Au
#define VMD_CLASS_MAP_RESET       0x005F3015u
#define VMD_GRID_SIZE_RESET       0x00010101u
#define VMD_GRID_CTRL_RESET       0x00000001u
#define VMD_LIST_CUTOFF2_RESET    0x00A3D70Au
#define VMD_SPREAD_GRID_RESET     0x02008020u
#define VMD_RING_SIZE_MIN         2u
#define VMD_RING_SIZE_MAX         65536u
#define VMD_RING_BASE_ALIGN       64u

/* ----------------------------------------------------------------------------
 * Register fields
 * ---------------------------------------------------------------------------- */
/* BUILD */
#define VMD_BUILD_PIPES_SHIFT     0u
#define VMD_BUILD_PIPES_MASK      0x000000FFu
#define VMD_BUILD_BANKS_SHIFT     8u
#define VMD_BUILD_BANKS_MASK      0x0000FF00u
#define VMD_BUILD_ATOMS_SHIFT     16u
#define VMD_BUILD_ATOMS_MASK      0xFFFF0000u
#define VMD_BUILD_ATOMS_UNIT      256u

/* CTRL */
#define VMD_CTRL_ABORT            0x00000001u

/* STATUS */
#define VMD_STATUS_BUSY           0x00000001u
#define VMD_STATUS_ABORT_BUSY     0x00000002u
#define VMD_STATUS_STOPPED        0x00000004u
#define VMD_STATUS_SWEEP          0x00000008u
#define VMD_STATUS_RUNS_SHIFT     4u
#define VMD_STATUS_RUNS_MASK      0x00000030u

/* RING_BASE_LO */
#define VMD_RING_BASE_LO_MASK     0xFFFFFFC0u

/* IRQ_STATUS and IRQ_ENABLE */
#define VMD_IRQ_FENCE             0x00000001u
#define VMD_IRQ_ERROR             0x00000002u
#define VMD_IRQ_ABORT             0x00000004u
#define VMD_IRQ_ALL               0x00000007u

/* FLAGS */
#define VMD_FLAGS_CLAMP           0x00000001u
#define VMD_FLAGS_SATURATION      0x00000002u

/* LOADED */
#define VMD_LOADED_ATOMS          0x00000001u
#define VMD_LOADED_TYPES          0x00000002u
#define VMD_LOADED_LIST           0x00000004u
#define VMD_LOADED_SLOT_SHIFT     8u
#define VMD_LOADED_SLOT_MASK      0x0000FF00u
#define VMD_LOADED_SLOT(k)        (1u << (VMD_LOADED_SLOT_SHIFT + (k)))
#define VMD_LOADED_NTYPES_SHIFT   16u
#define VMD_LOADED_NTYPES_MASK    0x007F0000u

/* GRID_SIZE: cells along x, y and z, 1 to 64 each, at most 4,096 in all */
#define VMD_GRID_NX_SHIFT         0u
#define VMD_GRID_NX_MASK          0x0000007Fu
#define VMD_GRID_NY_SHIFT         8u
#define VMD_GRID_NY_MASK          0x00007F00u
#define VMD_GRID_NZ_SHIFT         16u
#define VMD_GRID_NZ_MASK          0x007F0000u
#define VMD_GRID_DIM_MAX          64u
#define VMD_GRID_CELLS_MAX        4096u

/* GRID_CTRL */
#define VMD_GRID_REACH_SHIFT      0u
#define VMD_GRID_REACH_MASK       0x00000003u
#define VMD_GRID_PERIODIC_X       0x00000100u
#define VMD_GRID_PERIODIC_Y       0x00000200u
#define VMD_GRID_PERIODIC_Z       0x00000400u

/* HOME_LO and HOME_HI: lowest and highest home cell on each axis */
#define VMD_HOME_X_SHIFT          0u
#define VMD_HOME_X_MASK           0x0000003Fu
#define VMD_HOME_Y_SHIFT          8u
#define VMD_HOME_Y_MASK           0x00003F00u
#define VMD_HOME_Z_SHIFT          16u
#define VMD_HOME_Z_MASK           0x003F0000u

/* SPREAD_GRID: charge grid points along x, y and z, 8 to 512 each */
#define VMD_SPREAD_KX_SHIFT       0u
#define VMD_SPREAD_KX_MASK        0x000003FFu
#define VMD_SPREAD_KY_SHIFT       10u
#define VMD_SPREAD_KY_MASK        0x000FFC00u
#define VMD_SPREAD_KZ_SHIFT       20u
#define VMD_SPREAD_KZ_MASK        0x3FF00000u
#define VMD_SPREAD_GRID_MASK      0x3FFFFFFFu
#define VMD_SPREAD_K_MIN          8u
#define VMD_SPREAD_K_MAX          512u

/* CNT_CTRL */
#define VMD_CNT_CTRL_CLEAR        0x00000001u

/* CLASS_MAP: one byte per class c at bits 8c+7 to 8c */
#define VMD_CMAP_CLASS_SHIFT(c)   (8u * (c))
#define VMD_CMAP_DISP_ON          0x01u
#define VMD_CMAP_DISP_SLOT4       0x02u
#define VMD_CMAP_REP_ON           0x04u
#define VMD_CMAP_REP_SLOT5        0x08u
#define VMD_CMAP_ELEC_ON          0x10u
#define VMD_CMAP_ELEC_SEL_SHIFT   5u
#define VMD_CMAP_ELEC_SEL_MASK    0x60u
#define VMD_CMAP_RESERVED         0x80u
#define VMD_CMAP_MASK             0x00FFFFFFu

/* ----------------------------------------------------------------------------
 * Error causes (ERR_CAUSE)
 * ---------------------------------------------------------------------------- */
#define VMD_CAUSE_NONE            0u
#define VMD_CAUSE_BAD_OPCODE      1u
#define VMD_CAUSE_RESERVED        2u
#define VMD_CAUSE_MISALIGNED      3u
#define VMD_CAUSE_RANGE           4u
#define VMD_CAUSE_NOT_LOADED      5u
#define VMD_CAUSE_INDEX           6u
#define VMD_CAUSE_LIST_FORMAT     7u
#define VMD_CAUSE_LIST_COUNT      8u
#define VMD_CAUSE_AXI_READ        9u
#define VMD_CAUSE_AXI_WRITE       10u
#define VMD_CAUSE_LIST_FULL       11u

/* ----------------------------------------------------------------------------
 * Descriptors: 32 bytes, little-endian, as eight 32-bit words
 * ---------------------------------------------------------------------------- */
#define VMD_DESC_BYTES            32u
#define VMD_DESC_WORDS            8u

/* Opcodes */
#define VMD_OP_LOAD_ATOMS         0x01u
#define VMD_OP_LOAD_TABLE         0x02u
#define VMD_OP_LOAD_TYPES         0x03u
#define VMD_OP_RUN_PAIRS          0x04u
#define VMD_OP_STORE_FORCES       0x05u
#define VMD_OP_FENCE              0x06u
#define VMD_OP_EXPORT_FORCES      0x07u
#define VMD_OP_IMPORT_FORCES      0x08u
#define VMD_OP_BUILD_LIST         0x09u
#define VMD_OP_SPREAD_CHARGES     0x0Au
#define VMD_OP_STORE_GROUPS       0x0Bu

/* Word 0: opcode, flags and argument. VMD_DESC_CLEAR is the clear flag of
 * STORE_FORCES, EXPORT_FORCES and STORE_GROUPS. */
#define VMD_DESC_OPCODE_SHIFT     0u
#define VMD_DESC_OPCODE_MASK      0x000000FFu
#define VMD_DESC_IRQ              0x00000100u
#define VMD_DESC_CLEAR            0x00000200u
#define VMD_DESC_ENERGY           0x00000400u
#define VMD_DESC_VIRIAL           0x00000800u
#define VMD_DESC_BUILT            0x00001000u
#define VMD_DESC_EXCL             0x00001000u
#define VMD_DESC_GROUPS           0x00002000u
#define VMD_DESC_ARG_SHIFT        16u
#define VMD_DESC_ARG_MASK         0x007F0000u
#define VMD_DESC_WORD0_RESERVED   0xFF80C000u

/* Word 1: count, the list capacity in 16-bit words for BUILD_LIST. Words 2
 * and 3: address, low then high. Word 4: npairs of RUN_PAIRS or first of
 * EXPORT_FORCES and SPREAD_CHARGES. Words 4 and 5: cell table address of
 * BUILD_LIST. Words 6 and 7: index list address of IMPORT_FORCES or exclusion
 * row address of BUILD_LIST, low then high. A RUN_PAIRS with VMD_DESC_BUILT
 * keeps words 1 to 4 zero. A SPREAD_CHARGES uses the opcode, count and first
 * only, and keeps every other bit zero. A STORE_GROUPS uses the opcode,
 * VMD_DESC_CLEAR and the address only. */
#define VMD_DESC_COUNT_WORD       1u
#define VMD_DESC_ADDR_LO_WORD     2u
#define VMD_DESC_ADDR_HI_WORD     3u
#define VMD_DESC_NPAIRS_WORD      4u
#define VMD_DESC_FIRST_WORD       4u
#define VMD_DESC_INDEX_LO_WORD    6u
#define VMD_DESC_INDEX_HI_WORD    7u
#define VMD_DESC_CELLS_LO_WORD    4u
#define VMD_DESC_CELLS_HI_WORD    5u
#define VMD_DESC_ROWS_LO_WORD     6u
#define VMD_DESC_ROWS_HI_WORD     7u
#define VMD_DESC_ADDR_ALIGN       64u

/* Limits */
#define VMD_TABLE_SLOTS           8u
#define VMD_TYPES_MAX             64u
#define VMD_IMPORT_COUNT_MAX      65536u

/* ----------------------------------------------------------------------------
 * Atom records: 16 bytes, x, y and z in words 0 to 2, the rest in word 3
 * ---------------------------------------------------------------------------- */
#define VMD_ATOM_RECORD_BYTES     16u
#define VMD_ATOM_FIELDS_WORD      3u
#define VMD_ATOM_TYPE_SHIFT       0u
#define VMD_ATOM_TYPE_MASK        0x0000003Fu
#define VMD_ATOM_GROUP_SHIFT      6u
#define VMD_ATOM_GROUP_MASK       0x000000C0u
#define VMD_ATOM_CHARGE_SHIFT     16u
#define VMD_ATOM_CHARGE_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Neighbor list words
 * ---------------------------------------------------------------------------- */
#define VMD_LIST_INDEX_MASK       0x3FFFu
#define VMD_LIST_CLASS_SHIFT      14u
#define VMD_LIST_CLASS_NORMAL     0u
#define VMD_LIST_CLASS_EXCLUDED   1u
#define VMD_LIST_CLASS_SCALED14   2u
#define VMD_LIST_CLASS_HEADER     3u

/* ----------------------------------------------------------------------------
 * Stored forces
 * ---------------------------------------------------------------------------- */
#define VMD_FORCE_RECORD_BYTES    32u
#define VMD_TRAILER_BYTES         64u

/* Force record: three 64-bit words, then the overflow bits of word 3 */
#define VMD_RECORD_FX_WORD64      0u
#define VMD_RECORD_FY_WORD64      1u
#define VMD_RECORD_FZ_WORD64      2u
#define VMD_RECORD_FLAGS_WORD64   3u
#define VMD_RECORD_FLAGS_MASK     0x7u

/* ----------------------------------------------------------------------------
 * Stored group sums
 * ---------------------------------------------------------------------------- */
/* Four groups give ten group pairs, (0,0), (0,1), (0,2), (0,3), (1,1), (1,2),
 * (1,3), (2,2), (2,3), (3,3), numbered 0 to 9. VMD_GROUP_PAIR takes a <= b.
 * Each pair has a Lennard-Jones and a Coulomb sum, signed 64-bit values in
 * 2^-32 kJ/mol, and bytes 160 to 191 of the three beats are zero. */
#define VMD_GROUPS                4u
#define VMD_GROUP_PAIRS           10u
#define VMD_GROUP_PAIR(a, b)      (4u * (a) - (a) * ((a) + 1u) / 2u + (b))
#define VMD_GROUP_SUMS_BYTES      192u
#define VMD_GROUP_LJ_OFFSET(p)    (16u * (p))
#define VMD_GROUP_COUL_OFFSET(p)  (16u * (p) + 8u)
#define VMD_GROUP_SUM_FRAC_BITS   32u

/* ----------------------------------------------------------------------------
 * Import index words: 16 bits, atom index in bits 13:0, bits 15:14 zero
 * ---------------------------------------------------------------------------- */
#define VMD_INDEX_WORD_BYTES      2u
#define VMD_INDEX_ATOM_MASK       0x3FFFu
#define VMD_INDEX_RESERVED_MASK   0xC000u

/* ----------------------------------------------------------------------------
 * List build inputs
 * ---------------------------------------------------------------------------- */
/* Cell table entry: 32 bits per cell c = x + nx (y + ny z) */
#define VMD_CELL_ENTRY_BYTES      4u
#define VMD_CELL_FIRST_SHIFT      0u
#define VMD_CELL_FIRST_MASK       0x0000FFFFu
#define VMD_CELL_COUNT_SHIFT      16u
#define VMD_CELL_COUNT_MASK       0xFFFF0000u

/* Exclusion row of atom a at rows + 64 a: 32 words of the list j format */
#define VMD_EXCL_ROW_BYTES        64u
#define VMD_EXCL_ROW_WORDS        32u
#define VMD_EXCL_CLASS_EMPTY      0u

/* Built lists are cut into i-lists of at most this many entries */
#define VMD_BUILT_LIST_MAX        256u

/* ----------------------------------------------------------------------------
 * Grid beats on m_axis_grid
 * ---------------------------------------------------------------------------- */
/* Four beats per atom, one per x plane. Value (b, c) of a beat is the signed
 * 32-bit word 4b + c, in units of 2^-28 e, and belongs to grid point
 * (x, (y + b) mod Ky, (z + c) mod Kz), with x, y and z taken from tuser. */
#define VMD_GRID_BEAT_BYTES       64u
#define VMD_GRID_BEATS_PER_ATOM   4u
#define VMD_GRID_VALUES           16u
#define VMD_GRID_VALUE_WORD(b, c) (4u * (b) + (c))
#define VMD_GRID_VALUE_FRAC_BITS  28u

/* tuser */
#define VMD_GRID_TUSER_X_SHIFT    0u
#define VMD_GRID_TUSER_X_MASK     0x000001FFu
#define VMD_GRID_TUSER_Y_SHIFT    9u
#define VMD_GRID_TUSER_Y_MASK     0x0003FE00u
#define VMD_GRID_TUSER_Z_SHIFT    18u
#define VMD_GRID_TUSER_Z_MASK     0x07FC0000u
#define VMD_GRID_TUSER_ABORT      0x08000000u

#endif /* VMD_REGS_H */
