[options]
mode prove
# The stencil's frame queue alone with 8 entries of 4 bits, free pushes and free pops. Unbounded
# by k-induction: the count matches the transfers and limits the pushes, the head is valid
# exactly when the queue holds an entry, an entry held at the head stays there, a chosen entry
# leaves once, in its place and intact, and no RAM word is read and written in one cycle.
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_ram_1r1w.sv vhc_pcd_stencil_frame_queue.sv pcd_stencil_frames_fv.sv --top pcd_stencil_frames_fv
prep -top pcd_stencil_frames_fv

[files]
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_pcd_stencil_frame_queue.sv
pcd_stencil_frames_fv.sv
