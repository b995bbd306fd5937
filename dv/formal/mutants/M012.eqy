# M012 equivalence

# The mutant resets the data of the held register write to all ones. That data is used only
# together with the held write's valid bit, which resets low and is set only by a write that
# loads the data in the same cycle. The port's held-read flag never leaves its reset value in
# this block, because the wait and response inputs are tied low, so opt_dff removes it before
# induction could start from a held read.
[gold]
read_slang gold/vhc_pkg.sv gold/vhc_apb_port.sv gold/vhc_event_counters.sv gold/vhc_ctrl.sv --top vhc_ctrl -G NUM_SETS=1 -G NUM_CONV=4
prep -top vhc_ctrl
opt_dff
async2sync

[gate]
read_slang gate/vhc_pkg.sv gate/vhc_apb_port.sv gate/vhc_event_counters.sv gate/vhc_ctrl.sv --top vhc_ctrl -G NUM_SETS=1 -G NUM_CONV=4
prep -top vhc_ctrl
opt_dff
async2sync

# Leave the held data and its valid bit unmatched under every name they have in the port and
# the block
[match vhc_ctrl]
gold-nomatch *write_data_s1,u_port.write_data
gate-nomatch *write_data_s1,u_port.write_data
gold-nomatch *write_valid_s1,u_port.write_valid
gate-nomatch *write_valid_s1,u_port.write_valid

[strategy sby]
use sby
depth 4
engine smtbmc yices
