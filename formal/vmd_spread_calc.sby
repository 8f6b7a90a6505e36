# Spread datapath proofs on one atom with free fractions, charge and grid
# size, its four planes fed with advance held high. The flow task proves
# that exactly four beats leave, bounded at depth 22: reset, the four
# planes, the latency of 15 cycles and the step that counts the last beat.
# The plane task, bounded at depth 14, proves that the four planes reach the
# product stage in steps 9 to 12 with the charge magnitude and sign and the
# x weight of their plane. Its weights are cut, because only their routing
# matters here.
#
# That the 64 values of an atom sum to exactly q x 2^16 is proved in parts,
# because the solvers time out on the whole. The weight stage proves that
# the four weights of an axis sum to 2^16 and that the explicit ones stay
# within bounds, and the product stage that every beat sums to its plane
# value with the charge's sign. The plane value is the magnitude times the
# x weight, by the multiplier itself, and the x weights of one atom come from
# one fraction and grid size, so the four beats sum to q x 2^16.

[tasks]
flow
plane
cover

[options]
flow: mode bmc
flow: depth 22
plane: mode bmc
plane: depth 14
cover: mode cover
cover: depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_calc_fv.sv vmd_spread_calc.v vmd_spread_weights.v vmd_spread_prod.v vmd_spread_remainder.v --top vmd_spread_calc_fv
prep -top vmd_spread_calc_fv
flatten
plane: cutpoint w:u_dut.u_weights_x.weights_reg w:u_dut.u_weights_y.weights_reg w:u_dut.u_weights_z.weights_reg
opt_clean

[file fv_config.svh]
`define FV_LATENCY 15
flow: `define FV_FLOW
plane: `define FV_PLANE

[files]
vmd_spread_calc_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread_calc.v
../rtl/vmd_spread_weights.v
../rtl/vmd_spread_prod.v
../rtl/vmd_spread_remainder.v
