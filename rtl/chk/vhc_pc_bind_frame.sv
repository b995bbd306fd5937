// Bind compressor framing checker

bind vhc_pc_frame vhc_pc_frame_chk #(
    .MAX_ROW_LEN(MAX_ROW_LEN)
) u_vhc_pc_frame_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tready                (s_axis_tready),
    .s_axis_tdata                 (s_axis_tdata),
    .s_axis_tuser                 (s_axis_tuser),
    .s_axis_tlast                 (s_axis_tlast),
    .ctrl_frame_enable            (ctrl_frame_enable),
    .ctrl_frame_force_raw         (ctrl_frame_force_raw),
    .ctrl_frame_row_len           (ctrl_frame_row_len),
    .egress_frame_credit_return   (egress_frame_credit_return),
    .frame_predict_valid          (frame_predict_valid),
    .frame_predict_item           (frame_predict_item),
    .frame_ctrl_view_open         (frame_ctrl_view_open),
    .frame_ctrl_dropping          (frame_ctrl_dropping),
    .frame_ctrl_idle              (frame_ctrl_idle),
    .frame_ctrl_event_view_in     (frame_ctrl_event_view_in),
    .frame_ctrl_event_view_dropped(frame_ctrl_event_view_dropped),
    .frame_ctrl_event_no_trailer  (frame_ctrl_event_no_trailer),
    .frame_ctrl_event_long        (frame_ctrl_event_long),
    .frame_ctrl_event_orphan      (frame_ctrl_event_orphan),
    .frame_ctrl_event_sample_in   (frame_ctrl_event_sample_in),
    .credits                      (credits),
    .pending_header               (pending_header),
    .close_by_header              (close_by_header),
    .close_by_limit               (close_by_limit)
);
