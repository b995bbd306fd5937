[options]
mode prove
# The ingest unit alone with MAX_ROW_LEN 8 and MAX_PIXELS 16, a free input stream (closing
# headers, orphans, short and long views) and free settings within the register checks. The
# stencil returns one credit for each item sent earlier, after any delay. Unbounded by abc pdr:
# ingest never builds an item without credit A, and its counter plus the items out equals the
# stencil FIFO's 64 entries. With pcd_stencil_credit this closes credit A.

[engines]
abc pdr

[script]
read_slang -D FORMAL vhc_pcd_pkg.sv vhc_crc32.sv vhc_pcd_ingest.sv pcd_ingest_credit_fv.sv --top pcd_ingest_credit_fv
prep -top pcd_ingest_credit_fv

[files]
../../rtl/vhc_pcd_pkg.sv
../../rtl/vhc_crc32.sv
../../rtl/vhc_pcd_ingest.sv
pcd_ingest_credit_fv.sv
