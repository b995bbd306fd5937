[options]
mode bmc
# The ownership proof of the slot proof with MAX_ROW_LEN 2 and a ring of 6 entries, so that the
# ring wraps and a first row that pops during a drain meets the ring's limit. Rows of two
# pixels are all even, so the slot proof covers odd rows. Bounded at depth 16 from reset, in
# which up to thirteen items pop, because each step past it takes minutes.
depth 16

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D STENCIL_SMALL_RING vhc_pcd_pkg.sv vhc_pcd_stencil_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv vhc_pcd_stencil_window.sv vhc_pcd_stencil_frame_queue.sv vhc_pcd_stencil.sv pcd_stencil_fv.sv --top pcd_stencil_fv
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
