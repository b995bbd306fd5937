// Bind cover-point checkers

bind vhc_ctrl vhc_cover_ctrl u_vhc_cover_ctrl (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr_word      (paddr[APB_ADDR_W-1:2]),
    .pstrb           (pstrb),
    .pready          (pready),
    .pslverr         (pslverr),
    .apb_addr_hit    (apb_addr_hit),
    .unit_ctrl_events(unit_ctrl_events)
);

bind vhc_table_mgr vhc_cover_tables #(
    .NUM_SETS(NUM_SETS)
) u_vhc_cover_tables (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .view_open                (view_open),
    .swap_accept              (swap_accept),
    .swap_refuse              (swap_refuse),
    .complete_refuse          (complete_refuse),
    .swap_take                (swap_take),
    .pending_swap             (pending_swap),
    .active_bank              (active_bank),
    .datapath_read            (datapath_read_s1),
    .engine_read_valid        (engine_read_valid),
    .engine_write_valid       (engine_write_valid),
    .axi_bank_valid           (axi_bank_valid),
    .axi_bank_write           (axi_bank_write),
    .axi_bank_select          (axi_bank_select),
    .axi_error_write_beat     (u_axi.error_beat && u_axi.write_pop),
    .axi_beat_tables          (u_axi.beat.table_select),
    .axi_beat_owned           (u_axi.target_owned),
    .axi_beat_pending         (u_axi.target_pending),
    .axi_beat_active          (u_axi.target_active),
    .capture_table_own        (capture_table_own),
    .capture_table_wr_valid   (capture_table_wr_valid),
    .capture_table_prior_valid(capture_table_prior_valid),
    .capture_table_done       (capture_table_done),
    .tracker_owns             (tracker_owns),
    .tracker_table_rd_valid   (tracker_table_rd_valid),
    .tracker_table_wr_valid   (tracker_table_wr_valid),
    .tracker_table_done       (tracker_table_done),
    .s_axi_awaddr             (s_axi_awaddr),
    .s_axi_awvalid            (s_axi_awvalid),
    .s_axi_awready            (s_axi_awready),
    .s_axi_bresp              (s_axi_bresp),
    .s_axi_bvalid             (s_axi_bvalid),
    .s_axi_bready             (s_axi_bready),
    .s_axi_araddr             (s_axi_araddr),
    .s_axi_arvalid            (s_axi_arvalid),
    .s_axi_arready            (s_axi_arready),
    .s_axi_rresp              (s_axi_rresp),
    .s_axi_rvalid             (s_axi_rvalid),
    .s_axi_rready             (s_axi_rready)
);

bind vhc_capture_ctrl vhc_cover_capture u_vhc_cover_capture (
    .clk          (clk),
    .rst_n        (rst_n),
    .tap_trailer  (tap_trailer),
    .tap_crc_error(tap_status.crc_err),
    .decide_s1    (decide_s1),
    .accept_s1    (accept_s1),
    .accepted     (accepted),
    .cap_frames   (cfg_q.cap_frames)
);

bind vhc_flat_capture vhc_cover_flat u_vhc_cover_flat (
    .clk                  (clk),
    .rst_n                (rst_n),
    .accum_flat_pass_valid(accum_flat_pass_valid),
    .accum_flat_pass_sum  (accum_flat_pass_sum)
);

bind vhc_badchan vhc_cover_badchan u_vhc_cover_badchan (
    .clk                  (clk),
    .rst_n                (rst_n),
    .correct_badchan_valid(correct_badchan_valid),
    .column               (correct_badchan_beat.chan[COLUMN_W-1:0]),
    .in_bad               (in_bad)
);
