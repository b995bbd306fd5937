// Bind packer checker

bind vhc_pc_pack vhc_pc_pack_chk u_vhc_pc_pack_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .code_pack_valid       (code_pack_valid),
    .code_pack_item        (code_pack_item),
    .sample_in             (sample_in),
    .acc_bits              (acc_bits),
    .acc_fill              (acc_fill),
    .pack_egress_word_count(pack_egress_word_count),
    .pack_egress_words     (pack_egress_words),
    .pack_egress_release   (pack_egress_release)
);
