[options]
mode prove
# The repair unit alone, with free items of any kind in any order and with any gaps. Unbounded
# by k-induction: every item leaves exactly once and in input order, with its view, data, raw
# count and cause flags unchanged, and a valid pixel's C' unchanged; a header or trailer leaves
# exactly three cycles after it enters whatever follows it; a pixel leaves exactly two cycles
# after the next item enters and never before. At most three items are inside the unit.
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vhc_pcd_pkg.sv vhc_pcd_repair.sv pcd_repair_fv.sv --top pcd_repair_fv
prep -top pcd_repair_fv

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_pcd_repair.sv
pcd_repair_fv.sv
