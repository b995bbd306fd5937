// Bind photon-counting stencil proof checker

bind vhc_pcd_stencil vhc_pcd_stencil_proof_chk #(
    .MAX_ROW_LEN      (MAX_ROW_LEN),
    .RING_DEPTH       (RING_DEPTH),
    .FRAME_QUEUE_DEPTH(FRAME_QUEUE_DEPTH)
) u_vhc_pcd_stencil_proof_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .head_pop            (head_pop),
    .head                (head),
    .bank_read_s1        (bank_read_s1),
    .bank_read_address_s1(bank_read_address_s1),
    .bank_write_s1       (bank_write_s1),
    .write_address_s1    (write_address_s1),
    .first_write_s1      (first_write_s1),
    .first_slot_s1       (first_slot_s1),
    .issue_valid_s1      (issue_valid_s1),
    .issue_item_s1       (issue_item_s1),
    .issue_valid_s3      (issue_valid_s3),
    .issue_item_s3       (issue_item_s3)
);
