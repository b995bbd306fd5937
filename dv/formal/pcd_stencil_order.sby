[options]
mode bmc
# The stencil alone with MAX_ROW_LEN 4, a ring of 10 entries and two first pixel registers. Its
# input FIFO is cut loose and its head offers well-framed views of any ROW_LEN and NUM_ROWS,
# short and empty views included, after any gap. Credit B is cut loose, so issues stall in any
# cycle. Bounded at depth 12 from reset, in which up to nine items pop, because each step past it
# takes minutes: every item popped issues exactly once and in order, each pixel at its own row,
# column and index and each frame with its own geometry. From the issue, the window and the sums
# are a fixed pipeline.
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D STENCIL_ORDER vhc_pcd_pkg.sv vhc_pcd_stencil_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv vhc_pcd_stencil_window.sv vhc_pcd_stencil_frame_queue.sv vhc_pcd_stencil.sv pcd_stencil_fv.sv --top pcd_stencil_fv
prep -top pcd_stencil_fv
flatten
cutpoint w:u_stencil.head_valid w:u_stencil.head_bits
cutpoint c:*credit_count* t:*dff* %i
opt -full
opt_mem
opt_clean

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_pcd_stencil_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_fifo.sv
../../rtl/vhc_pcd_stencil_window.sv
../../rtl/vhc_pcd_stencil_frame_queue.sv
../../rtl/vhc_pcd_stencil.sv
pcd_stencil_fv.sv
