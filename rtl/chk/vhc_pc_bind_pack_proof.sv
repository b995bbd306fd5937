// Bind bit packing proof checker

bind vhc_pc_pack vhc_pc_pack_proof_chk u_vhc_pc_pack_proof_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .code_pack_valid       (code_pack_valid),
    .code_pack_item        (code_pack_item),
    .pack_egress_word_count(pack_egress_word_count),
    .pack_egress_words     (pack_egress_words),
    .pack_egress_release   (pack_egress_release)
);
