// Bind photon-counting repair proof checker

bind vhc_pcd_repair vhc_pcd_repair_proof_chk u_vhc_pcd_repair_proof_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pileup_repair_valid (pileup_repair_valid),
    .pileup_repair_item  (pileup_repair_item),
    .repair_stencil_valid(repair_stencil_valid),
    .repair_stencil_item (repair_stencil_item)
);
