// Bind table manager checkers

bind vhc_table_mgr vhc_table_mgr_chk #(
    .NUM_SETS(NUM_SETS),
    .NUM_CONV(NUM_CONV)
) u_vhc_table_mgr_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .correct_table_req            (correct_table_req),
    .table_correct_rsp            (table_correct_rsp),
    .read_stage_sample            (request_s1.sample),
    .read_stage_header            (request_s1.header),
    .read_stage_trailer           (request_s1.trailer),
    .view_open                    (view_open),
    .active_bank                  (active_bank),
    .pending_swap                 (pending_swap),
    .table_valid                  (table_valid),
    .slice_valid                  (slice_valid),
    .swap_take                    (swap_take),
    .swap_accept                  (swap_accept),
    .owned                        (owned),
    .locked                       (locked),
    .dark_rdata                   (dark_rdata),
    .flat_rdata                   (flat_rdata),
    .slice_rdata                  (slice_rdata),
    .prior_grant                  (prior_grant),
    .table_capture_prior_rsp_valid(table_capture_prior_rsp_valid),
    .tracker_grant                (tracker_grant),
    .table_tracker_rd_rsp_valid   (table_tracker_rd_rsp_valid),
    .table_ctrl_events            (table_ctrl_events)
);

bind vhc_table_bank vhc_table_bank_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_vhc_table_bank_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .active_bank       (active_bank),
    .swap_take         (swap_take),
    .datapath_read     (datapath_read),
    .datapath_addr     (datapath_addr),
    .engine_read_valid (engine_read_valid),
    .engine_read_addr  (engine_read_addr),
    .engine_read_ready (engine_read_ready),
    .engine_write_valid(engine_write_valid),
    .engine_write_addr (engine_write_addr),
    .engine_write_data (engine_write_data),
    .axi_valid         (axi_valid),
    .axi_write         (axi_write),
    .axi_bank          (axi_bank),
    .axi_addr          (axi_addr),
    .axi_ready         (axi_ready),
    .datapath_ce       (datapath_ce),
    .engine_read_ce    (engine_read_ce),
    .engine_write_ce   (engine_write_ce),
    .axi_ce            (axi_ce),
    .ram_ce            (ram_ce),
    .ram_we            (ram_we),
    .ram_addr          (ram_addr),
    .ram_wdata         (ram_wdata)
);

bind vhc_table_axi vhc_table_axi_chk u_vhc_table_axi_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axi_awid    (s_axi_awid),
    .s_axi_awlen   (s_axi_awlen),
    .s_axi_awvalid (s_axi_awvalid),
    .s_axi_awready (s_axi_awready),
    .s_axi_wvalid  (s_axi_wvalid),
    .s_axi_wready  (s_axi_wready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_bresp   (s_axi_bresp),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_arid    (s_axi_arid),
    .s_axi_arlen   (s_axi_arlen),
    .s_axi_arvalid (s_axi_arvalid),
    .s_axi_arready (s_axi_arready),
    .s_axi_rid     (s_axi_rid),
    .s_axi_rdata   (s_axi_rdata),
    .s_axi_rresp   (s_axi_rresp),
    .s_axi_rlast   (s_axi_rlast),
    .s_axi_rvalid  (s_axi_rvalid),
    .s_axi_rready  (s_axi_rready),
    .axi_bank_valid(axi_bank_valid),
    .axi_bank_write(axi_bank_write)
);
