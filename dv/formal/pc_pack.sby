[options]
mode prove
# Selector items are free apart from their packet order (header, samples, trailer), and the
# coder forms every item the packer sees. The CRC field is not checked here.
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pc_pkg.sv vhc_pc_code.sv vhc_crc32.sv vhc_pc_pack.sv pc_pack_fv.sv --top pc_pack_fv
prep -top pc_pack_fv

[files]
../../rtl/vhc_pc_pkg.sv
../../rtl/vhc_pc_code.sv
../../rtl/vhc_crc32.sv
../../rtl/vhc_pc_pack.sv
pc_pack_fv.sv
