// Bind reciprocal checker

bind vhc_recip vhc_recip_chk #(
    .TAG_W(TAG_W)
) u_vhc_recip_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_operand(in_operand),
    .in_tag    (in_tag),
    .out_valid (out_valid),
    .out_mant  (out_mant),
    .out_exp   (out_exp),
    .out_tag   (out_tag)
);
