// Bind flat capture checker

bind vhc_flat_capture vhc_flat_capture_chk #(
    .TAG_W(TAG_W)
) u_vhc_flat_capture_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .capture_flat_cfg       (capture_flat_cfg),
    .correct_flat_tap       (correct_flat_tap),
    .capture_flat_frame     (capture_flat_frame),
    .flat_accum_valid       (flat_accum_valid),
    .capture_flat_pass_start(capture_flat_pass_start),
    .accum_flat_pass_valid  (accum_flat_pass_valid),
    .accum_flat_pass_chan   (accum_flat_pass_chan),
    .accum_flat_pass_sum    (accum_flat_pass_sum),
    .accum_flat_pass_sticky (accum_flat_pass_sticky),
    .flat_recip_valid       (flat_recip_valid),
    .flat_recip_operand     (flat_recip_operand),
    .flat_recip_tag         (flat_recip_tag),
    .flat_table_wr_valid    (flat_table_wr_valid),
    .flat_table_wr_chan     (flat_table_wr_chan),
    .flat_table_wr_data     (flat_table_wr_data),
    .entry_valid_s17        (entry_valid[17]),
    .plain_s17              (!entry_pipe[17].low && !entry_pipe[17].sticky),
    .product_s17            (product_s17),
    .exp_s17                (exp_pipe[17]),
    .valid_s18              (valid_s18),
    .valid_s19              (valid_s19)
);
