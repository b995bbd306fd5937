// Bind accumulator checker

bind vhc_accum vhc_accum_chk #(
    .PASS_LAT(PASS_LAT)
) u_vhc_accum_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .engine_accum_valid     (engine_accum_valid),
    .capture_accum_end_valid(capture_accum_end_valid),
    .engine_accum_pass_valid(engine_accum_pass_valid),
    .accum_engine_pass_valid(accum_engine_pass_valid),
    .committed              (committed),
    .read_request           (read_request),
    .write_request          (write_request)
);
