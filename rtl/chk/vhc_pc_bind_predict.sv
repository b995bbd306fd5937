// Bind compressor predictor checker

bind vhc_pc_predict vhc_pc_predict_chk #(
    .MAX_ROW_LEN(MAX_ROW_LEN)
) u_vhc_pc_predict_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frame_predict_valid (frame_predict_valid),
    .frame_predict_item  (frame_predict_item),
    .predict_select_valid(predict_select_valid),
    .predict_select_item (predict_select_item),
    .row_read            (row_read),
    .row_read_addr       (row_read_addr),
    .row_write           (row_write),
    .row_write_addr      (row_write_addr),
    .row_write_data      (row_write_data),
    .select_s2           (select_s2),
    .is_sample_s2        (is_sample_s2)
);
