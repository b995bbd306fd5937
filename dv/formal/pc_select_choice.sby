[options]
mode prove
# The 24 Rice cost sums are cut loose where the choice starts, so every cost vector is
# checked. RAW cost, ZERO and FORCE_RAW come from free items in view order.
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pc_pkg.sv vhc_pc_select_cost.sv pc_select_choice_fv.sv --top pc_select_choice_fv
prep -top pc_select_choice_fv
flatten
memory_map
opt_clean
cutpoint c:*cost_s2* t:*dff* %i

[files]
../../rtl/vhc_pc_pkg.sv
../../rtl/vhc_pc_select_cost.sv
pc_select_choice_fv.sv
