[options]
mode bmc
# Bounded at 18 cycles from reset: views with any gaps, short blocks closed by their trailers,
# their options, reads and output order. A full block closes at cycle 17 at the earliest, so
# its option and reads lie beyond this depth. The Rice sums and the choice are cut loose, so
# options are free values. No unbounded proof is given: the option queue bound rests on
# counting the blocks that the ring can hold, and k-induction did not close on it.
depth 18

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vhc_pc_pkg.sv vhc_ram_1r1w.sv vhc_pc_select_cost.sv vhc_pc_select_ring.sv vhc_pc_select.sv pc_select_ring_fv.sv --top pc_select_ring_fv
prep -top pc_select_ring_fv
flatten
memory_map
opt_clean
cutpoint c:*cost_s2* c:*level4_s4* %u t:*dff* %i
opt_clean

[files]
../../rtl/vhc_pc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_pc_select_cost.sv
../../rtl/vhc_pc_select_ring.sv
../../rtl/vhc_pc_select.sv
pc_select_ring_fv.sv
