// Bind compressor cover-point checkers

bind vhc_pc_code vhc_pc_cover_code u_vhc_pc_cover_code (
    .clk              (clk),
    .rst_n            (rst_n),
    .select_code_valid(select_code_valid),
    .select_code_item (select_code_item)
);

bind vhc_pc_frame vhc_pc_cover_frame u_vhc_pc_cover_frame (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tuser     (s_axis_tuser),
    .s_axis_tlast     (s_axis_tlast),
    .view_open        (view_open),
    .view_drop        (view_drop),
    .close_by_header  (close_by_header),
    .close_by_limit   (close_by_limit),
    .orphan_beat      (orphan_beat),
    .open_view        (open_view),
    .ctrl_frame_enable(ctrl_frame_enable),
    .credits          (credits)
);
