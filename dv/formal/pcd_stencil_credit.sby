[options]
mode prove
# The stencil alone with MAX_ROW_LEN 8, free items and free credit returns. Items are sent only
# while ingest's credit A counter is not zero (64 credits, one spent per item sent and one
# returned per pop), and pile-up and repair pass them on after any delay. Egress returns one
# credit B for each item issued earlier. Unbounded by k-induction: credit A is conserved and the
# stencil's input FIFO never overflows, and credit B is conserved and no item issues without it.
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pcd_pkg.sv vhc_pcd_stencil_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv vhc_pcd_stencil_window.sv vhc_pcd_stencil_frame_queue.sv vhc_pcd_stencil.sv pcd_stencil_credit_fv.sv --top pcd_stencil_credit_fv
prep -top pcd_stencil_credit_fv

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_pcd_stencil_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_fifo.sv
../../rtl/vhc_pcd_stencil_window.sv
../../rtl/vhc_pcd_stencil_frame_queue.sv
../../rtl/vhc_pcd_stencil.sv
pcd_stencil_credit_fv.sv
