# Accumulator bank combining proof on one watched row, sums and overflow
# flags, by k-induction at depth 6, at the real widths. The RAM is kept as an
# array.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I . vmd_accum_bank_fv.sv vmd_accum_bank.v vmd_ram_1r1w.v --top vmd_accum_bank_fv
prep -top vmd_accum_bank_fv

[files]
vmd_accum_bank_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_accum_bank.v
../rtl/vmd_ram_1r1w.v
../rtl/vmd_ram_macros.vh
