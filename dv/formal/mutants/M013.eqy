[gold]
read_slang gold/vhc_pkg.sv gold/vhc_recip_seed.sv gold/vhc_recip.sv --top vhc_recip
prep -top vhc_recip
async2sync

[gate]
read_slang gate/vhc_pkg.sv gate/vhc_recip_seed.sv gate/vhc_recip.sv --top vhc_recip
prep -top vhc_recip
async2sync

[match vhc_recip]
gold-nomatch y1_s8
gate-nomatch y1_s8
gold-nomatch d1_s8
gate-nomatch d1_s8
gold-nomatch stage_valid
gate-nomatch stage_valid

[strategy sby]
use sby
depth 4
engine smtbmc yices
