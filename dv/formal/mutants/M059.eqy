# M059 equivalence

# The mutant resets the word address of the held register write to all ones. That address is
# used only together with the held write's valid bit, which resets low and is set only by a
# write that loads the address in the same cycle. The port's held-read flag never leaves its
# reset value in this block, because the wait and response inputs are tied low, so opt_dff
# removes it before induction could start from a held read.
[gold]
read_slang gold/vhc_pc_pkg.sv gold/vhc_apb_port.sv gold/vhc_event_counters.sv gold/vhc_pc_ctrl.sv --top vhc_pc_ctrl
prep -top vhc_pc_ctrl
opt_dff
memory_map
async2sync

[gate]
read_slang gate/vhc_pc_pkg.sv gate/vhc_apb_port.sv gate/vhc_event_counters.sv gate/vhc_pc_ctrl.sv --top vhc_pc_ctrl
prep -top vhc_pc_ctrl
opt_dff
memory_map
async2sync

# Leave the held address, its valid bit and the clear decoded from them unmatched under every
# name they have in the port, the block and the counters, so that all of them sit in the
# partitions that use the address
[match vhc_pc_ctrl]
gold-nomatch *write_word_s1,*write_addr_s1,u_port.write_addr,*write_valid_s1,u_port.write_valid
gate-nomatch *write_word_s1,*write_addr_s1,u_port.write_addr,*write_valid_s1,u_port.write_valid
gold-nomatch counter_clear_valid,counter_clear_index,u_counters.clear_valid,u_counters.clear_index
gate-nomatch counter_clear_valid,counter_clear_index,u_counters.clear_valid,u_counters.clear_index
gold-nomatch u_counters.clear_hit
gate-nomatch u_counters.clear_hit

# Prove each net as a whole rather than bit by bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine smtbmc yices
