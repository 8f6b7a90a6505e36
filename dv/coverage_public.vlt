// ============================================================================
// coverage_public.vlt : inner signals that small-build coverage runs reach
// ============================================================================
`verilator_config

// Accumulator rows, which the halo modules read and set through the hierarchy
public_flat_rw -module "vmd_ram_1r1w" -var "mem_reg"

// A public clock in every module and the RAM wrappers kept as scopes, so
// that the hierarchy down to those rows can be walked
public_flat_rd -module "*" -var "clk"
public -module "vmd_ram_1rw"
public -module "vmd_ram_1r1w"
