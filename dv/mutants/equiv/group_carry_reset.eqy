# ============================================================================
# group_carry_reset.eqy : reset value of the group read-out carry
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_reduce.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_reduce.v

[script]
prep -top vmd_reduce

# The carry is reset together with the stage 3 valid, and the high slice
# adds it only for a valid stage 3 sum. The valid and the nets that read the
# high slice sum are therefore proved as one piece with the carry.
[match vmd_reduce]
gold-nomatch group_carry_reg,s3_valid_reg,high_add,group_high_sum,sum_write,beat_done,beat_next
gate-nomatch group_carry_reg,s3_valid_reg,high_add,group_high_sum,sum_write,beat_done,beat_next

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
