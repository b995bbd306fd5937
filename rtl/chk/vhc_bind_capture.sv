// Bind capture engine checker

bind vhc_capture vhc_capture_chk #(
    .NUM_CONV(NUM_CONV)
) u_vhc_capture_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ctrl_capture_arm             (ctrl_capture_arm),
    .capture_ctrl_state           (capture_ctrl_state),
    .capture_ctrl_events          (capture_ctrl_events),
    .engine_cfg                   (engine_cfg),
    .capture_table_own            (capture_table_own),
    .capture_table_own_set        (capture_table_own_set),
    .capture_table_own_table      (capture_table_own_table),
    .capture_table_wr_valid       (capture_table_wr_valid),
    .capture_table_wr_chan        (capture_table_wr_chan),
    .capture_table_done           (capture_table_done),
    .capture_table_prior_valid    (capture_table_prior_valid),
    .capture_table_prior_chan     (capture_table_prior_chan),
    .table_capture_prior_ready    (table_capture_prior_ready),
    .table_capture_prior_rsp_valid(table_capture_prior_rsp_valid),
    .accum_engine_pass_valid      (accum_engine_pass_valid),
    .capture_recip_valid          (capture_recip_valid),
    .capture_recip_operand        (capture_recip_operand)
);
