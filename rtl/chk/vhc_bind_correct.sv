// Bind correction datapath checker

bind vhc_correct vhc_correct_chk #(
    .NUM_SETS(NUM_SETS),
    .LATENCY (LAST_STAGE + 1),
    .CREDIT_W(CREDIT_W)
) u_vhc_correct_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ingest_correct_valid (ingest_correct_valid),
    .ingest_correct_beat  (ingest_correct_beat),
    .correct_ingest_ready (correct_ingest_ready),
    .correct_table_req    (correct_table_req),
    .response_set         (table_correct_rsp.tables.set),
    .correct_egress_valid (correct_egress_valid),
    .correct_egress_beat  (correct_egress_beat),
    .egress_correct_credit(egress_correct_credit),
    .correct_engine_tap   (correct_engine_tap),
    .correct_ctrl_events  (correct_ctrl_events),
    .credit_count         (credit_count),
    .response_valid       (stage_valid[RSP_STAGE]),
    .response_kind        (beat_s4.kind)
);
