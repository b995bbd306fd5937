// Bind the ingest checkers

bind vhc_ingest vhc_ingest_chk #(
    .NUM_SETS   (NUM_SETS),
    .NUM_CONV   (NUM_CONV),
    .READY_LIMIT(READY_LIMIT)
) u_vhc_ingest_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_tvalid       (s_axis_tvalid),
    .s_axis_tready       (s_axis_tready),
    .s_axis_tdata        (s_axis_tdata),
    .s_axis_tuser        (s_axis_tuser),
    .s_axis_tlast        (s_axis_tlast),
    .ingest_correct_valid(ingest_correct_valid),
    .ingest_correct_beat (ingest_correct_beat),
    .correct_ingest_ready(correct_ingest_ready),
    .ingest_ctrl_events  (ingest_ctrl_events),
    .ingest_ctrl_missing (ingest_ctrl_missing),
    .fifo_push_valid     (push_s4),
    .fifo_push_ready     (fifo_push_ready),
    .fifo_count          (fifo_count),
    .split_s0            (split_s0)
);

bind vhc_ingest_stuck vhc_ingest_stuck_chk u_vhc_ingest_stuck_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .primed   (primed),
    .ram_read (ram_read),
    .ram_write(ram_write)
);
