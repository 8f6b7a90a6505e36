// ============================================================================
// coverage_public.vlt : inner signals that small-build coverage runs reach
// ============================================================================
`verilator_config

// Accumulator rows, which the halo modules read and set through the hierarchy
public_flat_rw -module "vmd_ram_1r1w" -var "mem_reg"

// A public clock in every module, the write clock of the register-file macros
// among them, and the RAM wrappers kept as scopes. The scopes down to the
// accumulator rows and to the macro tiles, which the macro module looks up,
// are then visible.
public_flat_rd -module "*" -var "clk"
public_flat_rd -module "*" -var "wclk"
public -module "vmd_ram_1rw"
public -module "vmd_ram_1r1w"
