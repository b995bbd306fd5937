// Bind photon-counting pile-up checker

bind vhc_pcd_pileup vhc_pcd_pileup_chk #(
    .LATENCY         (LATENCY),
    .CURVE_READ_STAGE(INDEX_STAGE)
) u_vhc_pcd_pileup_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ingest_pileup_valid       (ingest_pileup_valid),
    .ingest_pileup_item        (ingest_pileup_item),
    .pileup_table_pixel_read   (pileup_table_pixel_read),
    .pileup_table_pixel_set    (pileup_table_pixel_set),
    .pileup_table_pixel_index  (pileup_table_pixel_index),
    .table_pileup_pixel_entry  (table_pileup_pixel_entry),
    .pileup_table_curve_read   (pileup_table_curve_read),
    .pileup_table_curve_set    (pileup_table_curve_set),
    .pileup_table_curve_segment(pileup_table_curve_segment),
    .table_pileup_curve_word   (table_pileup_curve_word),
    .pileup_repair_valid       (pileup_repair_valid),
    .pileup_repair_item        (pileup_repair_item)
);
