# Group sums of one pipeline, with free adds, reads, clears and resets. The
# sums task proves at the real 32-bit slices that every sum, with the carry
# it is owed, equals its own reference of the addends of its group pair less
# what clears took away, also when clears meet adds. The total task proves at
# 1-bit slices that the ten sums of each energy equal one reference sum of all
# addends less what reads with clear returned, restarted by clear-all. Both
# are unbounded proofs by k-induction at depth 3. At 2-bit slices the total
# was still open after five minutes, because the solver has to reorder the
# ten-term sum.

[tasks]
sums
total
cover

[options]
sums: mode prove
total: mode prove
cover: mode cover
sums: depth 3
total: depth 3
cover: depth 12

[engines]
sums: smtbmc bitwuzla
total: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -I . fv_config.svh vmd_pipe_groups_fv.sv vmd_pipe_groups.v --top vmd_pipe_groups_fv
prep -top vmd_pipe_groups_fv

[file fv_config.svh]
total: `define FV_SLICE_W 1
total: `define FV_TOTAL
cover: `define FV_SLICE_W 4
cover: `define FV_TOTAL

[files]
vmd_pipe_groups_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_pipe_groups.v
