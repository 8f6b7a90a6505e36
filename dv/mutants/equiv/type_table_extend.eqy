# ============================================================================
# type_table_extend.eqy : zero extension of the type index product
# ============================================================================

[gold]
read_verilog -Igold/rtl gold/rtl/vmd_type_table.v
read_verilog -lib gold/rtl/vmd_ram_1rw.v

[gate]
read_verilog -Igate/rtl gate/rtl/vmd_type_table.v
read_verilog -lib gate/rtl/vmd_ram_1rw.v

[script]
prep -top vmd_type_table

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
