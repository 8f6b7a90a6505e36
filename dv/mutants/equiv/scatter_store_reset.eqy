# ============================================================================
# scatter_store_reset.eqy : reset value of the store read flag of a bank
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_scatter.v gold/rtl/vmd_accum_bank.v gold/rtl/vmd_fifo.v gold/rtl/vmd_rr_arb.v
read_verilog -lib gold/rtl/vmd_ram_1r1w.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_scatter.v gate/rtl/vmd_accum_bank.v gate/rtl/vmd_fifo.v gate/rtl/vmd_rr_arb.v
read_verilog -lib gate/rtl/vmd_ram_1r1w.v

[script]
prep -flatten -top vmd_scatter
memory_map

# A bank's store word may differ from its reset until the next read loads it,
# so the comparison is made at the scatter ports. The store read path from
# the beat issue to the output FIFO, and the stage C logic that reads the
# word, are proved as one piece with the bank registers. The RAMs are black
# boxes: both sides must give them the same reads and writes.
[match vmd_scatter]
gold-nomatch *.u_accum.b_store_reg,*.u_accum.c_base_reg,*.u_accum.c_valid_reg,*.u_accum.store_rd_*
gold-nomatch *.u_accum.low_base,*.u_accum.d_low_next,*.u_accum.d_carry_next,*.u_accum.d_base_*_next
gold-nomatch *.store_row,bank_store_*,rd_*_reg,hold_*,pick_*,u_out_fifo.in_*,u_out_fifo.push
gate-nomatch *.u_accum.b_store_reg,*.u_accum.c_base_reg,*.u_accum.c_valid_reg,*.u_accum.store_rd_*
gate-nomatch *.u_accum.low_base,*.u_accum.d_low_next,*.u_accum.d_carry_next,*.u_accum.d_base_*_next
gate-nomatch *.store_row,bank_store_*,rd_*_reg,hold_*,pick_*,u_out_fifo.in_*,u_out_fifo.push

# Below the top level of the unit only registers and the RAM connections are
# match points, so every other net there is proved in the piece of the
# register that it feeds. This takes the job from 1,135 pieces to 478.
gold-nomatch /(?!.*_reg(\[[0-9]+\])?$)(?!.*\.(ram_|u_ram$)).*\..*/
gate-nomatch /(?!.*_reg(\[[0-9]+\])?$)(?!.*\.(ram_|u_ram$)).*\..*/

# Each slot of the output FIFO holds the whole store read path, so the four
# slots are proved as one piece rather than four.
[collect vmd_scatter]
group u_out_fifo.slot_reg*

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
