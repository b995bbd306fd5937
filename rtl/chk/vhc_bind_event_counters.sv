// Bind the event counter checker

bind vhc_event_counters vhc_event_counters_chk #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .COUNT_W     (COUNT_W),
    .AMOUNT_W    (AMOUNT_W),
    .AMOUNT_MASK (AMOUNT_MASK)
) u_vhc_event_counters_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_pulse (event_pulse),
    .event_amount(event_amount),
    .clear_valid (clear_valid),
    .clear_index (clear_index),
    .counts      (counts)
);
