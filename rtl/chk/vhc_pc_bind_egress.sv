// Bind compressor output FIFO checker

bind vhc_pc_egress vhc_pc_egress_chk #(
    .RAM_COUNT_W     (RAM_COUNT_W),
    .PREFETCH_COUNT_W(PREFETCH_COUNT_W),
    .PENDING_W       (PENDING_W)
) u_vhc_pc_egress_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .pack_egress_word_count      (pack_egress_word_count),
    .pack_egress_words           (pack_egress_words),
    .pack_egress_release         (pack_egress_release),
    .m_axis_tvalid               (m_axis_tvalid),
    .m_axis_tready               (m_axis_tready),
    .m_axis_tdata                (m_axis_tdata),
    .m_axis_tuser                (m_axis_tuser),
    .m_axis_tlast                (m_axis_tlast),
    .egress_frame_credit_return  (egress_frame_credit_return),
    .egress_ctrl_empty           (egress_ctrl_empty),
    .egress_ctrl_event_word_out  (egress_ctrl_event_word_out),
    .egress_ctrl_event_packet_out(egress_ctrl_event_packet_out),
    .skid_valid                  (skid_valid),
    .skid_count_next             (skid_count_next),
    .bypass                      (bypass),
    .write_count                 (write_count),
    .ram_count                   (ram_count),
    .ram_read                    (ram_read),
    .read_valid_s1               (read_valid_s1),
    .read_valid_s2               (read_valid_s2),
    .prefetch_count              (prefetch_count)
);
