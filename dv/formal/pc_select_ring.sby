[options]
mode bmc
# Base case of the sample ring proof, whose induction step is pc_select_ring_step. Every
# property and invariant of the harness holds in the first 4 cycles from reset, for views with
# any gaps and a reset at any time. The Rice sums and the choice are cut loose, so options are
# free values.
depth 4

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
