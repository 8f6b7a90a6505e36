# Plane outer product with free inputs in every cycle, free advance and
# explicit y and z weights within the bounds proved of the weight stage,
# which the row and point stages read as they multiply. The plane value is
# cut, so it takes any value. Every task is bounded at depth 9 unless
# noted: seven advancing stages, the cycle that checks the output and one more.
# The bound tasks prove that each half of every explicit product is at most
# its operand half shifted left by 14, or by 15 for the middle weight, at
# depth 4 for the rows and 7 for the points. Every other task cuts the
# products. The value tasks assume those bounds and prove that an explicit
# product is at most a quarter of its operand, or a half for the middle
# weight, at depth 5 and 8. The rows and column tasks assume these, so no
# remainder wraps. The four rows then sum to exactly the plane value, and
# the four values of a column to exactly its row with the charge's sign, one
# task for each column.

[tasks]
row_bound
point_bound
row_value cut
point_value cut
rows cut
column_0 column cut
column_1 column cut
column_2 column cut
column_3 column cut
cover

[options]
row_bound: mode bmc
row_bound: depth 4
point_bound: mode bmc
point_bound: depth 7
row_value: mode bmc
row_value: depth 5
point_value: mode bmc
point_value: depth 8
rows: mode bmc
column: mode bmc
cover: mode cover
rows: depth 9
column: depth 9
cover: depth 9

[engines]
# The column tasks hold the state in bit vectors rather than uninterpreted
# functions (--stbv). Only the encoding changes, and Yices needs less time.
row_bound: smtbmc bitwuzla
point_bound: smtbmc bitwuzla
row_value: smtbmc yices
point_value: smtbmc yices
rows: smtbmc yices
column: smtbmc --stbv yices
cover: smtbmc yices

[script]
read_slang --single-unit -I . fv_config.svh vmd_spread_prod_fv.sv vmd_spread_prod.v vmd_spread_remainder.v --top vmd_spread_prod_fv
prep -top vmd_spread_prod_fv
flatten
cutpoint w:u_dut.plane_a_reg
row_bound: cutpoint w:u_dut.g_column*high_reg w:u_dut.g_column*low_reg
point_bound: cutpoint w:u_dut.g_row*high_reg w:u_dut.g_row*low_reg
cut: cutpoint w:u_dut.g_row*high_reg w:u_dut.g_row*low_reg w:u_dut.g_column*high_reg w:u_dut.g_column*low_reg
opt_clean

[file fv_config.svh]
row_bound: `define FV_STEADY
row_bound: `define FV_ROW_BOUND
point_bound: `define FV_STEADY
point_bound: `define FV_POINT_BOUND
row_value: `define FV_HALVES
row_value: `define FV_ROW_VALUE
point_value: `define FV_HALVES
point_value: `define FV_POINT_VALUE
rows: `define FV_VALUES
rows: `define FV_ROWS
column: `define FV_VALUES
column_0: `define FV_COLUMN 0
column_1: `define FV_COLUMN 1
column_2: `define FV_COLUMN 2
column_3: `define FV_COLUMN 3

[files]
vmd_spread_prod_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_spread_prod.v
../rtl/vmd_spread_remainder.v
