// Bind compressor register block checker

bind vhc_pc_ctrl vhc_pc_ctrl_chk #(
    .MAX_ROW_LEN(MAX_ROW_LEN),
    .COUNT_W    (COUNT_W)
) u_vhc_pc_ctrl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .irq                 (irq),
    .ctrl_frame_enable   (ctrl_frame_enable),
    .ctrl_frame_force_raw(ctrl_frame_force_raw),
    .ctrl_frame_row_len  (ctrl_frame_row_len),
    .frame_ctrl_view_open(frame_ctrl_view_open),
    .frame_ctrl_dropping (frame_ctrl_dropping),
    .egress_ctrl_empty   (egress_ctrl_empty),
    .unit_ctrl_events    (unit_ctrl_events),
    .irq_status          (irq_status_q),
    .irq_enable          (irq_enable_q),
    .counter_counts      (counter_counts)
);
