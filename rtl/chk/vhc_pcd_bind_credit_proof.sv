// Bind photon-counting credit proof checker

bind vhc_pcd_top vhc_pcd_credit_proof_chk u_vhc_pcd_credit_proof_chk (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .ingest_credits         (u_ingest.credits),
    .ingest_send            (u_ingest.item_valid_s1),
    .repair_stencil_valid   (repair_stencil_valid),
    .stencil_fifo_push_ready(u_stencil.fifo_push_ready),
    .stencil_fifo_count     (u_stencil.fifo_count),
    .stencil_ingest_credit  (stencil_ingest_credit),
    .stencil_credit_count   (u_stencil.credit_count),
    .stencil_issue          (u_stencil.issue),
    .matrix_egress_valid    (matrix_egress_valid),
    .egress_beat_valid_s1   (u_egress.beat_valid_s1),
    .egress_data_count      (u_egress.data_count),
    .egress_data_push_ready (u_egress.data_push_ready),
    .egress_frame_push_ready(u_egress.frame_push_ready),
    .m_axis_tvalid          (m_axis_tvalid),
    .egress_stencil_credit  (egress_stencil_credit)
);
