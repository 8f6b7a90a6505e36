# Spline weights of one axis with a free fraction and grid size in every
# cycle and free advance. The scaled fraction is cut, so T takes any value,
# and the cube multipliers are kept. Both tasks are bounded at depth 9:
# seven advancing stages, the cycle that checks the output and one more.
# The weights task proves that the four weights after seven stages, which
# the x axis uses, sum to exactly 2^16. The bounds task proves that the
# explicit weights after six stages, which the y and z axes use, stay below
# 2^14 for the outer ones and below 2^15 for the middle one, as the product
# stage assumes.

[tasks]
weights
bounds
cover

[options]
weights: mode bmc
bounds: mode bmc
cover: mode cover
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_weights_fv.sv vmd_spread_weights.v vmd_spread_remainder.v --top vmd_spread_weights_fv
prep -top vmd_spread_weights_fv
flatten
cutpoint w:u_dut.scaled_high_reg w:u_dut.scaled_low_reg
opt_clean

[file fv_config.svh]
weights: `define FV_WEIGHTS
bounds: `define FV_BOUNDS

[files]
vmd_spread_weights_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread_weights.v
../rtl/vmd_spread_remainder.v
