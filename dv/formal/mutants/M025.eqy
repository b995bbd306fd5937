# M025 equivalence

# The mutant resets the flat engine's accumulator request high. The capture block passes that
# request on only while the capture mode sampled at arm is flat, and that mode resets to dark
# mean in the same reset, so the request is masked until its first clock after reset clears it.
# The proof therefore runs on vhc_capture, where the mode select is, at two converters and one
# set, which the select does not depend on.

# Read the accumulator and the reciprocal as black boxes
# They are the same modules in both designs, so eqy only has to prove their inputs equal.
[gold]
read_slang gold/vhc_pkg.sv gold/vhc_ram_sp.sv gold/vhc_mul2.sv gold/vhc_recip_seed.sv gold/vhc_recip.sv gold/vhc_accum.sv gold/vhc_capture_ctrl.sv gold/vhc_dark_capture.sv gold/vhc_flat_capture.sv gold/vhc_capture.sv --top vhc_capture -G NUM_CONV=2 -G NUM_SETS=1 --blackboxed-module vhc_accum --blackboxed-module vhc_recip
prep -top vhc_capture
memory_map
async2sync

[gate]
read_slang gate/vhc_pkg.sv gate/vhc_ram_sp.sv gate/vhc_mul2.sv gate/vhc_recip_seed.sv gate/vhc_recip.sv gate/vhc_accum.sv gate/vhc_capture_ctrl.sv gate/vhc_dark_capture.sv gate/vhc_flat_capture.sv gate/vhc_capture.sv --top vhc_capture -G NUM_CONV=2 -G NUM_SETS=1 --blackboxed-module vhc_accum --blackboxed-module vhc_recip
prep -top vhc_capture
memory_map
async2sync

# Leave the mutated request unmatched, and the aliases of the sampled capture registers too,
# so that the register itself is the only match point of the mode
[match vhc_capture]
gold-nomatch *flat_accum_valid
gate-nomatch *flat_accum_valid
gold-nomatch engine_cfg,u_ctrl.capture_engine_cfg,u_dark.capture_dark_cfg,u_flat.capture_flat_cfg
gate-nomatch engine_cfg,u_ctrl.capture_engine_cfg,u_dark.capture_dark_cfg,u_flat.capture_flat_cfg

# Prove each net as a whole rather than bit by bit
[collect *]
join *

# Give the request's select the capture register with its reset
# Cut at the register, the mode could be flat in the first cycle after reset, when the mutated
# request is high, and the partition would fail although the design cannot get there.
[partition *]
amend flat_mode engine_accum_valid
amend u_ctrl.cfg_q engine_accum_valid

[strategy sby]
use sby
depth 4
engine smtbmc yices
