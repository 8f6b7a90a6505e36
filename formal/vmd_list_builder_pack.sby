# List packer proofs at 4 banks by k-induction at depth 4, with the walker's
# chunk and row rules, the credit limit and the write path's idle as
# assumptions and the full 32-bit capacity. The memories are mapped to flops
# and split by bit, so that the entry values, which no property reads, drop
# out.

[tasks]
capacity_b4 capacity b4
entries_b4 entries b4

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I . fv_config.svh vmd_list_builder_pack_fv.sv vmd_list_builder_pack.v vmd_list_builder_excl.v vmd_list_builder_out.v vmd_fifo.v vmd_ram_1r1w.v --top vmd_list_builder_pack_fv
prep -top vmd_list_builder_pack_fv
flatten
memory_map
opt -fast
splitcells
opt_clean

[file fv_config.svh]
capacity: `define FV_CAPACITY
entries: `define FV_ENTRIES
b4: `define FV_BANKS 4

[files]
vmd_list_builder_pack_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_list_builder_pack.v
../rtl/vmd_list_builder_excl.v
../rtl/vmd_list_builder_out.v
../rtl/vmd_fifo.v
../rtl/vmd_ram_1r1w.v
../rtl/vmd_ram_macros.vh
