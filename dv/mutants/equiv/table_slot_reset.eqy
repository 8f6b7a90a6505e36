# ============================================================================
# table_slot_reset.eqy : reset value of the table load slot
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_desc_engine_jobs.v gold/dv/mutants/equiv/table_slot_taken.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_desc_engine_jobs.v gate/dv/mutants/equiv/table_slot_taken.v

[script]
prep -flatten -top table_slot_taken

# The slot differs from its reset value once a load starts, and a table load
# flag is set or the slot sent only for a table load. The load registers are
# therefore proved as one piece with the slot.
[match table_slot_taken]
gold-nomatch slot,u_jobs.tload_req_slot,u_jobs.load_slot_reg,u_jobs.load_kind_reg,u_jobs.load_valid_reg,u_jobs.load_active_reg
gate-nomatch slot,u_jobs.tload_req_slot,u_jobs.load_slot_reg,u_jobs.load_kind_reg,u_jobs.load_valid_reg,u_jobs.load_active_reg

[collect *]
join *

# The request valid is also read back by the slot mask
[partition *]
sticky *tload_req_valid

[strategy pdr]
use sby
engine abc pdr
