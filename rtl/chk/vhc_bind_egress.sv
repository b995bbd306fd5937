// Bind output stream checker

bind vhc_egress vhc_egress_chk #(
    .COUNT_W(COUNT_W)
) u_vhc_egress_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .correct_egress_valid (correct_egress_valid),
    .correct_egress_beat  (correct_egress_beat),
    .egress_correct_credit(egress_correct_credit),
    .fifo_push_ready      (fifo_push_ready),
    .fifo_count           (fifo_count),
    .m_axis_tvalid        (m_axis_tvalid),
    .m_axis_tready        (m_axis_tready),
    .m_axis_tdata         (m_axis_tdata),
    .m_axis_tuser         (m_axis_tuser),
    .m_axis_tlast         (m_axis_tlast),
    .egress_ctrl_events   (egress_ctrl_events),
    .egress_ctrl_empty    (egress_ctrl_empty)
);
