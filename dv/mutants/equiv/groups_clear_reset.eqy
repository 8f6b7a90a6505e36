# ============================================================================
# groups_clear_reset.eqy : reset value of the group read-out clear flag
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_desc_engine_jobs.v gold/dv/mutants/equiv/groups_clear_taken.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_desc_engine_jobs.v gate/dv/mutants/equiv/groups_clear_taken.v

[script]
prep -flatten -top groups_clear_taken

# The clear flag keeps its reset value only until a STORE_GROUPS starts, and
# the group job flag, which the start of a read-out needs, is set only by
# that descriptor. Both flags are therefore proved as one piece with it.
[match groups_clear_taken]
gold-nomatch clear,u_jobs.groups_clear,u_jobs.groups_clear_reg,u_jobs.groups_job_reg,u_jobs.groups_start_reg
gate-nomatch clear,u_jobs.groups_clear,u_jobs.groups_clear_reg,u_jobs.groups_job_reg,u_jobs.groups_start_reg

[collect *]
join *

# The start is also read back by the clear mask
[partition *]
sticky *groups_start

[strategy pdr]
use sby
engine abc pdr
