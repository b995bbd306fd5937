// Bind output FIFO and reservation proof checkers

bind vhc_pc_egress vhc_pc_egress_proof_chk #(
    .RAM_COUNT_W     (RAM_COUNT_W),
    .PREFETCH_COUNT_W(PREFETCH_COUNT_W),
    .PENDING_W       (PENDING_W),
    .BANK_ADDR_W     (BANK_ADDR_W)
) u_vhc_pc_egress_proof_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pack_egress_word_count(pack_egress_word_count),
    .pack_egress_words     (pack_egress_words),
    .pack_egress_release   (pack_egress_release),
    .m_axis_tvalid         (m_axis_tvalid),
    .m_axis_tready         (m_axis_tready),
    .m_axis_tdata          (m_axis_tdata),
    .m_axis_tuser          (m_axis_tuser),
    .m_axis_tlast          (m_axis_tlast),
    .skid_valid            (skid_valid),
    .skid_count_next       (skid_count_next),
    .ram_count             (ram_count),
    .read_valid_s1         (read_valid_s1),
    .read_valid_s2         (read_valid_s2),
    .prefetch_count        (prefetch_count),
    .prefetch_reserved     (prefetch_reserved),
    .ram_read_row          (ram_read_index[INDEX_W-1:1]),
    .bank_re               (bank_re),
    .bank_we               (bank_we),
    .bank_waddr            (bank_waddr)
);

bind vhc_pc_top vhc_pc_credit_proof_chk u_vhc_pc_credit_proof_chk (
    .clk                       (clk),
    .rst_n                     (rst_sync_n),
    .s_axis_tready             (s_axis_tready),
    .frame_predict_valid       (frame_predict_valid),
    .frame_predict_kind        (frame_predict_item.kind),
    .frame_credits             (u_frame.credits),
    .frame_pending_header      (u_frame.pending_header),
    .pack_egress_word_count    (pack_egress_word_count),
    .pack_egress_release       (pack_egress_release),
    .egress_frame_credit_return(egress_frame_credit_return),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready)
);
