# Spread datapath proofs on two atoms with free fractions, charges and grid
# sizes, each entering as its four planes in order, with idle cycles and
# flush pulses free. The weight unit's outputs after six and seven stages
# are cut, so they take any value in every cycle. Both tasks are bounded at
# depth 26: reset, eight beats, the latency of 15 cycles and the step that
# checks the last beat out.
#
# The flow task, with advance free, proves that a beat is presented exactly
# when a beat that entered and was not flushed has advanced 15 times, and
# that busy is high exactly while such a beat is in flight. The operands
# task holds advance high, because every register of the datapath other
# than the valid and start bits is written only with advance. With advance
# free the solver's time doubled with every step and passed ten minutes at
# step 18. The task proves that the unit is fed the x, y and z axes of an
# atom with its plane 0 at positions 1, 2 and 3, and that every plane of an
# atom reaches the products with the
# charge magnitude and sign, the x weight of its own plane and the explicit
# y and z weights that the unit gave as that atom's plane 0 passed, and
# leaves with those points and its own last flag. A second atom may follow
# the first at once, so its weight sets are loaded while the first atom's
# planes still read theirs.
#
# That the 64 values of an atom sum to exactly q x 2^16 is proved in parts,
# because the solvers time out on the whole. The weight stage proves that
# the four weights of the x axis sum to 2^16 and that the explicit weights of
# the y and z axes stay within bounds, and the product stage that every beat
# sums to its plane value with the charge's sign. The plane value is the
# magnitude times the x weight, by the multiplier itself, and the operands
# task proves that the four planes of an atom take the four x weights of one
# unit output.

[tasks]
flow
operands
cover

[options]
flow: mode bmc
operands: mode bmc
cover: mode cover
depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_calc_fv.sv vmd_spread_calc.v vmd_spread_weights.v vmd_spread_prod.v vmd_spread_remainder.v --top vmd_spread_calc_fv
prep -top vmd_spread_calc_fv
flatten
cutpoint w:u_dut.u_weights.weights_reg w:u_dut.u_weights.points_reg
cutpoint w:u_dut.u_weights.weight_outer_t_reg w:u_dut.u_weights.weight_outer_a_reg w:u_dut.u_weights.weight_middle_reg
cutpoint w:u_dut.u_weights.upper_f_reg w:u_dut.u_weights.points_f_reg
opt_clean

[file fv_config.svh]
`define FV_LATENCY 15
flow: `define FV_FLOW
operands: `define FV_OPERANDS

[files]
vmd_spread_calc_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread_calc.v
../rtl/vmd_spread_weights.v
../rtl/vmd_spread_prod.v
../rtl/vmd_spread_remainder.v
