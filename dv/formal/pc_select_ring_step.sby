[options]
mode bmc
# Induction step of the sample ring proof, whose base case is pc_select_ring. From any state
# out of reset in which every property and invariant of the harness holds, they all hold in the
# next cycle, for any input and a reset at any time. With the base case they hold in every
# cycle from reset, unbounded: the ring holds at most 20 entries and never reads and writes one
# entry in a cycle, the option queue never overflows, every option carries its block's length,
# a sample leaves only after its block's option and with it, and a chosen item leaves intact
# and in its place. The Rice sums and the choice are cut loose, so options are free values.
# The step is a two-cycle bmc from a free state, because ABC decides it in minutes where
# smtbmc's k-induction does not.
depth 2

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D INDUCTION_STEP vhc_pc_pkg.sv vhc_ram_1r1w.sv vhc_pc_select_cost.sv vhc_pc_select_ring.sv vhc_pc_select.sv pc_select_ring_fv.sv --top pc_select_ring_fv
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
