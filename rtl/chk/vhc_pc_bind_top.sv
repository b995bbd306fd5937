// Bind projection compressor top-level checker

bind vhc_pc_top vhc_pc_top_chk u_vhc_pc_top_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .rst_sync_n                (rst_sync_n),
    .s_axis_tready             (s_axis_tready),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tuser              (m_axis_tuser),
    .m_axis_tlast              (m_axis_tlast),
    .pwrite                    (pwrite),
    .paddr_word                (paddr[PC_APB_ADDR_W-1:2]),
    .prdata                    (prdata),
    .pready                    (pready),
    .pslverr                   (pslverr),
    .irq                       (irq),
    .frame_predict_valid       (frame_predict_valid),
    .frame_predict_kind        (frame_predict_item.kind),
    .pack_egress_word_count    (pack_egress_word_count),
    .pack_egress_release       (pack_egress_release),
    .egress_frame_credit_return(egress_frame_credit_return),
    .frame_ctrl_view_open      (frame_ctrl_view_open),
    .frame_ctrl_idle           (frame_ctrl_idle),
    .egress_ctrl_empty         (egress_ctrl_empty),
    .unit_ctrl_events          (unit_ctrl_events)
);
