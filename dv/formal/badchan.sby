[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vhc_pkg.sv vhc_ram_1r1w.sv vhc_badchan.sv badchan_fv.sv --top badchan_fv
prep -top badchan_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_badchan.sv
badchan_fv.sv
