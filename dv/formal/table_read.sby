[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top table_read_fv vhc_pkg.sv vhc_ram_sp.sv vhc_fifo.sv vhc_table_bank.sv vhc_table_axi.sv vhc_table_mgr.sv table_read_fv.sv
prep -top table_read_fv

[files]
../../rtl/vhc_pkg.sv
../../rtl/vhc_ram_sp.sv
../../rtl/vhc_fifo.sv
../../rtl/vhc_table_bank.sv
../../rtl/vhc_table_axi.sv
../../rtl/vhc_table_mgr.sv
table_read_fv.sv
