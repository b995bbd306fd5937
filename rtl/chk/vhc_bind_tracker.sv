// Bind tracker checker

bind vhc_tracker vhc_tracker_chk #(
    .NUM_CONV(NUM_CONV)
) u_vhc_tracker_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .track_enable              (ctrl_tracker_cfg.track_enable),
    .correct_tracker_tap       (correct_tracker_tap),
    .table_tracker_pending     (table_tracker_pending),
    .tracker_table_rd_valid    (tracker_table_rd_valid),
    .tracker_table_rd_conv     (tracker_table_rd_conv),
    .table_tracker_rd_ready    (table_tracker_rd_ready),
    .table_tracker_rd_rsp_valid(table_tracker_rd_rsp_valid),
    .tracker_table_wr_valid    (tracker_table_wr_valid),
    .tracker_table_wr_conv     (tracker_table_wr_conv),
    .tracker_table_done        (tracker_table_done),
    .tracker_ctrl_walking      (tracker_ctrl_walking),
    .tracker_ctrl_swap_pending (tracker_ctrl_swap_pending),
    .tracker_ctrl_events       (tracker_ctrl_events),
    .stage_ram_read            (stage_ram_read),
    .stage_ram_write           (stage_ram_write)
);
