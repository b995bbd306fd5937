[gold]
read_slang gold/vhc_pkg.sv gold/vhc_ctrl_counters.sv gold/vhc_ctrl.sv --top vhc_ctrl -G NUM_SETS=1 -G NUM_CONV=4
prep -top vhc_ctrl
async2sync

[gate]
read_slang gate/vhc_pkg.sv gate/vhc_ctrl_counters.sv gate/vhc_ctrl.sv --top vhc_ctrl -G NUM_SETS=1 -G NUM_CONV=4
prep -top vhc_ctrl
async2sync

[match vhc_ctrl]
gold-nomatch write_data_s1
gate-nomatch write_data_s1
gold-nomatch write_valid_s1
gate-nomatch write_valid_s1

[strategy sby]
use sby
depth 4
engine smtbmc yices
