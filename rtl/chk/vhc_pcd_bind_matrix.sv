// Bind photon-counting matrix checker

bind vhc_pcd_matrix vhc_pcd_matrix_chk #(
    .LATENCY(LATENCY)
) u_vhc_pcd_matrix_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .stencil_matrix_valid     (stencil_matrix_valid),
    .stencil_matrix_item      (stencil_matrix_item),
    .table_matrix_coefs       (table_matrix_coefs),
    .matrix_egress_valid      (matrix_egress_valid),
    .matrix_egress_item       (matrix_egress_item),
    .matrix_ctrl_event_clipped(matrix_ctrl_event_clipped)
);
