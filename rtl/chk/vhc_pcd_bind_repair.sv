// Bind photon-counting pixel repair checker

bind vhc_pcd_repair vhc_pcd_repair_chk u_vhc_pcd_repair_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .pileup_repair_valid          (pileup_repair_valid),
    .pileup_repair_item           (pileup_repair_item),
    .repair_stencil_valid         (repair_stencil_valid),
    .repair_stencil_item          (repair_stencil_item),
    .repair_ctrl_event_bad        (repair_ctrl_event_bad),
    .repair_ctrl_event_saturated  (repair_ctrl_event_saturated),
    .repair_ctrl_event_order      (repair_ctrl_event_order),
    .repair_ctrl_event_range      (repair_ctrl_event_range),
    .repair_ctrl_event_unrecovered(repair_ctrl_event_unrecovered),
    .slot_valid                   (slot_valid),
    .slot_pixel                   (slot_pixel),
    .release_valid_s1             (release_valid_s1),
    .invalid_s1                   (invalid_s1),
    .left_found_s1                (left_found_s1),
    .right_found_s1               (right_found_s1)
);
