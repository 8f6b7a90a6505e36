# ============================================================================
# groups_job_reset.eqy : reset value of the group job flag
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_desc_engine_jobs.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_desc_engine_jobs.v

[script]
prep -top vmd_desc_engine_jobs

# The flag is read only in the collect and store states, which are entered
# only with a store, export or STORE_GROUPS start that sets it. The job
# state and the read-out busy select are therefore proved as one piece with
# the flag.
[match vmd_desc_engine_jobs]
gold-nomatch groups_job_reg,readout_busy,jstate_reg
gate-nomatch groups_job_reg,readout_busy,jstate_reg

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
