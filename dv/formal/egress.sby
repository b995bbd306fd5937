[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv vhc_mul2.sv vhc_correct.sv vhc_egress.sv egress_fv.sv --top egress_fv
prep -top egress_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_fifo.sv
../../rtl/vhc_mul2.sv
../../rtl/vhc_correct.sv
../../rtl/vhc_egress.sv
egress_fv.sv
