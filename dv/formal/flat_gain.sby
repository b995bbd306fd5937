[options]
mode prove
# Induction must span the 16 cycles from a pass sum to its table write, and the base case
# must reach a write after the reset and the pass start
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top flat_gain_fv vhc_pkg.sv vhc_mul2.sv vhc_flat_capture.sv flat_gain_fv.sv
prep -top flat_gain_fv
# Turn the stage arrays into flops, which the solver handles much faster than arrays
memory_map
opt_clean

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_mul2.sv
../../rtl/vhc_flat_capture.sv
flat_gain_fv.sv
