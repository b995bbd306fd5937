// Bind coder checker

bind vhc_pc_code vhc_pc_code_chk u_vhc_pc_code_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .select_code_valid         (select_code_valid),
    .select_code_item          (select_code_item),
    .code_pack_valid           (code_pack_valid),
    .code_pack_item            (code_pack_item),
    .code_ctrl_event_escape    (code_ctrl_event_escape),
    .code_ctrl_event_block_zero(code_ctrl_event_block_zero),
    .code_ctrl_event_block_raw (code_ctrl_event_block_raw),
    .code_ctrl_event_block_rice(code_ctrl_event_block_rice)
);
