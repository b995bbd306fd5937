// Bind photon-counting table set ownership proof checker

bind vhc_pcd_table vhc_pcd_table_proof_chk #(
    .IN_FLIGHT_W(IN_FLIGHT_W)
) u_vhc_pcd_table_proof_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ingest_table_header      (ingest_table_header),
    .table_ingest_set         (table_ingest_set),
    .ingest_table_item_valid  (ingest_table_item_valid),
    .ingest_table_item_set    (ingest_table_item_set),
    .matrix_table_item_valid  (matrix_table_item_valid),
    .matrix_table_item_set    (matrix_table_item_set),
    .pileup_table_pixel_read  (pileup_table_pixel_read),
    .pileup_table_pixel_set   (pileup_table_pixel_set),
    .pileup_table_curve_read  (pileup_table_curve_read),
    .pileup_table_curve_set   (pileup_table_curve_set),
    .ctrl_table_request_valid (ctrl_table_request_valid),
    .table_ctrl_response_valid(table_ctrl_response_valid),
    .table_ctrl_swap_pending  (table_ctrl_swap_pending),
    .table_ctrl_shadow_busy   (table_ctrl_shadow_busy),
    .table_ctrl_active_set    (table_ctrl_active_set),
    .in_flight                (in_flight),
    .pixel_port_access        (pixel_port_access),
    .curve_port_access        (curve_port_access),
    .port_set                 (port_set),
    .port_coef_write          (port_coef_write),
    .port_id_write            (port_id_write),
    .port_valid_write         (port_valid_write),
    .port_data_access         (u_port.data_access_s1),
    .port_data_write          (u_port.request_s1.write),
    .port_table_sel           (u_port.table_sel)
);
