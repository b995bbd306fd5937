// Bind sample ring proof checker

bind vhc_pc_select_ring vhc_pc_select_ring_proof_chk #(
    .RING_ADDR_W  (RING_ADDR_W),
    .RING_COUNT_W (RING_COUNT_W),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_vhc_pc_select_ring_proof_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .predict_select_valid  (predict_select_valid),
    .predict_select_item   (predict_select_item),
    .cost_ring_option_valid(cost_ring_option_valid),
    .cost_ring_option      (cost_ring_option),
    .cost_ring_block_short (cost_ring_block_short),
    .cost_ring_short_len   (cost_ring_short_len),
    .cost_ring_side_same   (cost_ring_side_same),
    .select_code_valid     (select_code_valid),
    .select_code_item      (select_code_item),
    .ring_write_ptr        (ring_write_ptr),
    .ring_read_ptr         (ring_read_ptr),
    .ring_sample_flags     (ring_sample_flags),
    .ring_count            (ring_count),
    .ring_read             (ring_read),
    .sample_read           (sample_read),
    .ring_head_sample      (ring_head_sample),
    .read_fill             (read_fill),
    .queue_count           (queue_count),
    .queue_pop             (queue_pop)
);
