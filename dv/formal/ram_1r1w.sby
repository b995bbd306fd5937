[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vhc_pkg.sv vhc_ram_1r1w.sv ram_1r1w_fv.sv --top ram_1r1w_fv
prep -top ram_1r1w_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
ram_1r1w_fv.sv
