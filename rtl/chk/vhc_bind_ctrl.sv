// Bind the register block checker

bind vhc_ctrl vhc_ctrl_chk #(
    .NUM_SETS(NUM_SETS)
) u_vhc_ctrl_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .psel                      (psel),
    .penable                   (penable),
    .pwrite                    (pwrite),
    .paddr                     (paddr),
    .pwdata                    (pwdata),
    .pstrb                     (pstrb),
    .prdata                    (prdata),
    .pready                    (pready),
    .pslverr                   (pslverr),
    .ctrl_cfg                  (ctrl_cfg),
    .ctrl_table_swap_valid     (ctrl_table_swap_valid),
    .ctrl_table_swap_tables    (ctrl_table_swap_tables),
    .ctrl_table_complete_valid (ctrl_table_complete_valid),
    .ctrl_table_complete_tables(ctrl_table_complete_tables),
    .ctrl_capture_arm          (ctrl_capture_arm),
    .ctrl_capture_abort        (ctrl_capture_abort),
    .unit_ctrl_events          (unit_ctrl_events),
    .ingest_ctrl_missing       (ingest_ctrl_missing),
    .counter_clear_valid       (counter_clear_valid),
    .counter_clear_index       (counter_clear_index),
    .counter_counts            (counter_counts),
    .irq_status                (irq_status_q),
    .irq_enable                (irq_enable_q),
    .irq                       (irq)
);
