// Bind option choice proof checker

bind vhc_pc_select_cost vhc_pc_select_choice_proof_chk u_vhc_pc_select_choice_proof_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .predict_select_valid  (predict_select_valid),
    .predict_select_item   (predict_select_item),
    .close_s2              (close_s2),
    .cost_s2               (cost_s2),
    .raw_cost_s2           (close_info_s2.raw_cost),
    .cost_ring_option_valid(cost_ring_option_valid),
    .cost_ring_option      (cost_ring_option),
    .cost_ring_block_short (cost_ring_block_short),
    .cost_ring_short_len   (cost_ring_short_len),
    .cost_ring_side_same   (cost_ring_side_same)
);
