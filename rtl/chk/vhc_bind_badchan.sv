// Bind bad-channel handler checker

bind vhc_badchan vhc_badchan_chk #(
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .PTR_W       (PTR_W),
    .RUN_W       (RUN_W),
    .READ_LATENCY(5)
) u_vhc_badchan_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .correct_badchan_valid(correct_badchan_valid),
    .correct_badchan_beat (correct_badchan_beat),
    .badchan_egress_valid (badchan_egress_valid),
    .badchan_egress_beat  (badchan_egress_beat),
    .badchan_ctrl_events  (badchan_ctrl_events),
    .write_ptr            (write_ptr),
    .release_ptr          (release_ptr),
    .read_ptr             (read_ptr),
    .read_enable          (read_enable),
    .in_bad               (in_bad),
    .in_release           (in_release),
    .run_start            (run_start),
    .sample_run           (sample_run),
    .run_end_we           (run_end_we),
    .run_end_re           (run_end_re),
    .run_end_raddr        (entry_s2.run),
    .view_interp          (view_interp)
);
