[gold]
read_slang gold/vhc_pkg.sv gold/vhc_ram_sp.sv gold/vhc_ingest_stuck.sv --top vhc_ingest_stuck -G NUM_CONV=2
prep -top vhc_ingest_stuck
memory_map
async2sync

[gate]
read_slang gate/vhc_pkg.sv gate/vhc_ram_sp.sv gate/vhc_ingest_stuck.sv --top vhc_ingest_stuck -G NUM_CONV=2
prep -top vhc_ingest_stuck
memory_map
async2sync

[match vhc_ingest_stuck]
gold-nomatch first_s4
gate-nomatch first_s4
gold-nomatch valid_s4
gate-nomatch valid_s4

[strategy sby]
use sby
depth 4
engine smtbmc yices
