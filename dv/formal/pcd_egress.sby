[options]
mode prove
# The egress unit alone. Items issue under the stencil's credit B rule (512 credits, one spent
# per issued item and one returned per output beat) and reach the output FIFO in order after
# any delay. Unbounded by k-induction: credits are conserved, the output FIFO and its framing
# queue never overflow and keep step, and every item leaves exactly once, in order, as the beat
# that the output stream's field table gives.
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vhc_pcd_pkg.sv vhc_ram_1r1w.sv vhc_fifo.sv vhc_pcd_egress.sv pcd_egress_fv.sv --top pcd_egress_fv
prep -top pcd_egress_fv

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_ram_1r1w.sv
../../rtl/vhc_fifo.sv
../../rtl/vhc_pcd_egress.sv
pcd_egress_fv.sv
