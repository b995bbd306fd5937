// Bind neighbour stencil checker

bind vhc_pcd_stencil vhc_pcd_stencil_chk #(
    .MAX_ROW_LEN      (MAX_ROW_LEN),
    .RING_DEPTH       (RING_DEPTH),
    .FIRST_SLOTS      (FIRST_SLOTS),
    .FRAME_QUEUE_DEPTH(FRAME_QUEUE_DEPTH)
) u_vhc_pcd_stencil_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .repair_stencil_valid (repair_stencil_valid),
    .repair_stencil_item  (repair_stencil_item),
    .fifo_push_ready      (fifo_push_ready),
    .fifo_count           (fifo_count),
    .stencil_ingest_credit(stencil_ingest_credit),
    .head_valid           (head_valid),
    .head_pop             (head_pop),
    .head                 (head),
    .credit_ok            (credit_ok),
    .credit_count         (credit_count),
    .egress_stencil_credit(egress_stencil_credit),
    .drain_active         (drain_active),
    .frame_push           (frame_push),
    .frame_room           (frame_room),
    .frame_valid          (frame_valid),
    .frame_count          (frame_count),
    .frame_header         (frame_header),
    .issue                (issue),
    .issue_pixel          (issue_pixel),
    .header_issue         (header_issue),
    .pop_stream           (pop_stream),
    .issue_column         (issue_column),
    .bank_read_s1         (bank_read_s1),
    .bank_read_address_s1 (bank_read_address_s1),
    .bank_write_s1        (bank_write_s1),
    .write_address_s1     (write_address_s1),
    .first_write_s1       (first_write_s1),
    .first_slot_s1        (first_slot_s1),
    .issue_valid_s1       (issue_valid_s1),
    .issue_item_s1        (issue_item_s1),
    .issue_item_s3        (issue_item_s3),
    .stencil_matrix_valid (stencil_matrix_valid),
    .stencil_matrix_item  (stencil_matrix_item)
);

bind vhc_pcd_stencil vhc_pcd_stencil_cover u_vhc_pcd_stencil_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .head          (head),
    .fifo_count    (fifo_count),
    .credit_count  (credit_count),
    .drain_active  (drain_active),
    .frame_push    (frame_push),
    .frame_valid   (frame_valid),
    .frame_header  (frame_header),
    .issue_valid_s3(issue_valid_s3),
    .issue_item_s3 (issue_item_s3),
    .bank_word_s3  (bank_word_s3)
);

// The frame queue presents every stored entry at once, so its head is never starved
bind vhc_pcd_stencil_frame_queue vhc_fifo_chk #(
    .DEPTH       (DEPTH),
    .WIDTH       (WIDTH),
    .FILL_LATENCY(0)
) u_vhc_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
