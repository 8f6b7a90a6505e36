# ============================================================================
# import_record_left_reset.eqy : reset value of the import record beat count
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_halo_import.v gold/rtl/vmd_fifo.v
read_verilog -lib gold/rtl/vmd_ram_1r1w.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_halo_import.v gate/rtl/vmd_fifo.v
read_verilog -lib gate/rtl/vmd_ram_1r1w.v

[script]
prep -flatten -top vmd_halo_import

# Both sides start from zeroed flops, and the sequential strategies run
# without X propagation. From an unknown start the proof of the record
# address registers did not finish in twenty minutes.
setundef -init -zero

# The record beat count is read only in the run state, which is entered
# only with a job start that loads it. The state register and the nets that
# read the count are therefore proved as one piece with it. The RAM is a
# black box: both sides must give it the same reads and writes.
[match vmd_halo_import]
gold-nomatch state_*,busy,running,begin_job,rec_left_*,rec_job_beats,rec_off_sum,rec_issue,rec_room_short,rec_room_next
gate-nomatch state_*,busy,running,begin_job,rec_left_*,rec_job_beats,rec_off_sum,rec_issue,rec_room_short,rec_room_next

[collect *]
join *

# The run time of pdr on the record address registers varies widely between
# runs of the same model, so a run that takes over two minutes is started
# again.
[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 120

[strategy pdr_again]
use sby
engine abc pdr
xprop off
timeout 120

[strategy pdr_last]
use sby
engine abc pdr
xprop off
