# Spread datapath proofs on one atom with free fractions, charge and grid
# size, its four planes fed with advance held high, bounded at depth 22:
# reset, the four planes, the latency of 15 cycles and the step that counts
# the last beat. The flow task proves that exactly four beats leave by then.
# The sum task, that their 64 values add to q x 2^16, has not finished within
# the time limit, on this datapath nor on the product stage alone with free
# weights, because it rests on the multipliers' arithmetic.

[tasks]
flow
sum
cover

[options]
flow: mode bmc
sum: mode bmc
cover: mode cover
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_calc_fv.sv vmd_spread_calc.v vmd_spread_weights.v vmd_spread_prod.v vmd_spread_remainder.v --top vmd_spread_calc_fv
prep -top vmd_spread_calc_fv
flatten
opt_clean

[file fv_config.svh]
`define FV_LATENCY 15
flow: `define FV_FLOW
sum: `define FV_SUM

[files]
vmd_spread_calc_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread_calc.v
../rtl/vmd_spread_weights.v
../rtl/vmd_spread_prod.v
../rtl/vmd_spread_remainder.v
