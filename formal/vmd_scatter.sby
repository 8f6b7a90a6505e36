# Scatter queue proofs at 2 pipelines and 2 banks and at 4 and 4, by
# k-induction at depth 8, with the pipelines' credit discipline and the run
# and import exclusion as assumptions. Flattening drops the unobserved force
# data path.

[tasks]
queue_b2 queue b2
queue_b4 queue b4
cover_b2 cover b2

[options]
queue: mode prove
queue: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --single-unit -I . fv_config.svh vmd_scatter_fv.sv vmd_scatter.v vmd_accum_bank.v vmd_fifo.v vmd_rr_arb.v vmd_ram_1r1w.v --top vmd_scatter_fv
prep -top vmd_scatter_fv
flatten
opt_clean

[file fv_config.svh]
b2: `define FV_PIPES 2
b2: `define FV_BANKS 2
b4: `define FV_PIPES 4
b4: `define FV_BANKS 4

[files]
vmd_scatter_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_scatter.v
../rtl/vmd_accum_bank.v
../rtl/vmd_fifo.v
../rtl/vmd_rr_arb.v
../rtl/vmd_ram_1r1w.v
../rtl/vmd_ram_macros.vh
