# Spread unit proofs at 8 banks by PDR, with every input free but for the
# job fields that the engine checks: no spread read in a bank cycle that the
# gather scheduler holds, and a presented grid beat held unchanged until it
# is transferred.

[tasks]
bank_b8 bank b8
hold_b8 hold b8

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_fv.sv vmd_spread.v vmd_spread_read.v vmd_spread_out.v vmd_spread_calc.v vmd_spread_weights.v vmd_spread_prod.v vmd_spread_remainder.v --top vmd_spread_fv
prep -top vmd_spread_fv
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[file fv_config.svh]
bank: `define FV_BANK
hold: `define FV_HOLD
b8: `define FV_BANKS 8

[files]
vmd_spread_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread.v
../rtl/vmd_spread_read.v
../rtl/vmd_spread_out.v
../rtl/vmd_spread_calc.v
../rtl/vmd_spread_weights.v
../rtl/vmd_spread_prod.v
../rtl/vmd_spread_remainder.v
