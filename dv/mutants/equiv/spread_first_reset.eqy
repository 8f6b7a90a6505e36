# ============================================================================
# spread_first_reset.eqy : reset value of the first atom of a spread job
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_desc_engine_seq.v gold/dv/mutants/equiv/spread_first_taken.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_desc_engine_seq.v gate/dv/mutants/equiv/spread_first_taken.v

[script]
prep -flatten -top spread_first_taken

# The first atom keeps its reset value only until a spread is checked, and
# the job valid is set only by a take that follows the check. The valid
# register is therefore proved as one piece with the first atom.
[match spread_first_taken]
gold-nomatch first,u_seq.spr_job_first,u_seq.spread_first_reg,u_seq.spread_valid_reg
gate-nomatch first,u_seq.spr_job_first,u_seq.spread_first_reg,u_seq.spread_valid_reg

[collect *]
join *

# The take is also read back by the valid register, and the valid by the mask
[partition *]
sticky *spread_take,*spr_job_valid

[strategy pdr]
use sby
engine abc pdr
