# M059 equivalence

# The mutant resets the word address of the held register write to all ones. That address is
# used only together with the held write's valid bit, which resets low and is set only by a
# write that loads the address in the same cycle.
[gold]
read_slang gold/vhc_pc_pkg.sv gold/vhc_pc_ctrl.sv --top vhc_pc_ctrl
prep -top vhc_pc_ctrl
memory_map
async2sync

[gate]
read_slang gate/vhc_pc_pkg.sv gate/vhc_pc_ctrl.sv --top vhc_pc_ctrl
prep -top vhc_pc_ctrl
memory_map
async2sync

# Leave the held address, its valid bit and the clear decoded from them unmatched, so that all of
# them sit in the partitions that use the address
[match vhc_pc_ctrl]
gold-nomatch write_word_s1,write_addr_s1,write_valid_s1,counter_clear_valid,counter_clear_index
gate-nomatch write_word_s1,write_addr_s1,write_valid_s1,counter_clear_valid,counter_clear_index

# Prove each net as a whole rather than bit by bit
[collect *]
join *

[strategy sby]
use sby
depth 4
engine smtbmc yices
