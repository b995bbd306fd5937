[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv fifo_fv.sv --top fifo_fv
prep -top fifo_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_fifo.sv
fifo_fv.sv
