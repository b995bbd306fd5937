// Bind photon-counting output FIFO order proof checker

bind vhc_pcd_egress vhc_pcd_egress_proof_chk #(
    .FIFO_COUNT_W(FIFO_COUNT_W)
) u_vhc_pcd_egress_proof_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .matrix_egress_valid  (matrix_egress_valid),
    .matrix_egress_item   (matrix_egress_item),
    .table_egress_table_id(table_egress_table_id),
    .m_axis_tvalid        (m_axis_tvalid),
    .m_axis_tready        (m_axis_tready),
    .m_axis_tdata         (m_axis_tdata),
    .m_axis_tuser         (m_axis_tuser),
    .m_axis_tlast         (m_axis_tlast),
    .beat_valid_s1        (beat_valid_s1),
    .data_push_ready      (data_push_ready),
    .frame_push_ready     (frame_push_ready),
    .data_count           (data_count),
    .frame_count          (frame_count)
);
