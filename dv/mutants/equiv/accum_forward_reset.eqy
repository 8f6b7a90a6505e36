# ============================================================================
# accum_forward_reset.eqy : reset value of the second forward flag of a bank
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_accum_bank.v
read_verilog -lib gold/rtl/vmd_ram_1r1w.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_accum_bank.v
read_verilog -lib gate/rtl/vmd_ram_1r1w.v

[script]
prep -top vmd_accum_bank

# The RAM is a black box: both sides must give it the same reads and writes.
# The forward flag and the stage D sum are read only with d_valid_reg, so
# these are proved together with it.
[match vmd_accum_bank]
gold-nomatch d_fwd2_reg,d_valid_reg,e_sum_next,high_*,base_flag,wrapped
gate-nomatch d_fwd2_reg,d_valid_reg,e_sum_next,high_*,base_flag,wrapped

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
