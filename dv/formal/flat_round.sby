[options]
mode prove
# The base case must reach a table write, six cycles after a reciprocal result
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top flat_round_fv vhc_pkg.sv vhc_mul2.sv vhc_flat_capture.sv flat_round_fv.sv
prep -top flat_round_fv
# Turn the stage arrays into flops, which the solver handles much faster than arrays
memory_map
opt_clean

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_mul2.sv
../../rtl/vhc_flat_capture.sv
flat_round_fv.sv
