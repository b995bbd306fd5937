[options]
mode prove
# The frame unit is real. The units from predictor to packer are a pool of reserved items that
# the packer takes in packet order (header, samples, trailer) but otherwise in any order and
# after any delay, completing the words that the packer's word patterns allow.
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pc_pkg.sv vhc_ram_1r1w.sv vhc_pc_frame.sv vhc_pc_egress.sv pc_egress_fv.sv --top pc_egress_fv
prep -top pc_egress_fv

[files]
../../rtl/vhc_pc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_pc_frame.sv
../../rtl/vhc_pc_egress.sv
pc_egress_fv.sv
