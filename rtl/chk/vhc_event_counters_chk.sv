// Event counter checker

module vhc_event_counters_chk #(
    parameter  int unsigned                    NUM_COUNTERS = 32,
    parameter  int unsigned                    COUNT_W      = 32,
    parameter  int unsigned                    AMOUNT_W     = 1,
    parameter  logic        [NUM_COUNTERS-1:0] AMOUNT_MASK  = '0,
    localparam int unsigned                    INDEX_W      = $clog2(NUM_COUNTERS)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_COUNTERS-1:0]               event_pulse,
    input logic [NUM_COUNTERS-1:0][AMOUNT_W-1:0] event_amount,
    input logic                                  clear_valid,
    input logic [     INDEX_W-1:0]               clear_index,
    input logic [NUM_COUNTERS-1:0][ COUNT_W-1:0] counts
);

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is checked before the edge after it.
  logic reset_armed;
  logic reset_seen;
  logic checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Add one event to a count, saturating at all ones
  function automatic logic [COUNT_W-1:0] expected_count(
      logic [COUNT_W-1:0] count, logic counted, logic adds_amount, logic [AMOUNT_W-1:0] amount);
    logic [COUNT_W:0] sum;
    if (!counted) begin
      return count;
    end
    sum = {1'b0, count} + (adds_amount ? (COUNT_W + 1)'(amount) : (COUNT_W + 1)'(1));
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Keep two cycles of events and one of counts
  logic [             1:0]               reset_history;
  logic                                  history_valid;
  logic [NUM_COUNTERS-1:0]               events_q1;
  logic [NUM_COUNTERS-1:0]               events_q2;
  logic [NUM_COUNTERS-1:0][AMOUNT_W-1:0] amounts_q1;
  logic [NUM_COUNTERS-1:0][AMOUNT_W-1:0] amounts_q2;
  logic                                  clear_valid_q;
  logic [     INDEX_W-1:0]               clear_index_q;
  logic [NUM_COUNTERS-1:0][ COUNT_W-1:0] counts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_history <= '0;
    end else begin
      reset_history <= {reset_history[0], 1'b1};
    end
  end

  assign history_valid = reset_history[1];

  always_ff @(posedge clk) begin
    events_q1     <= event_pulse;
    events_q2     <= events_q1;
    amounts_q1    <= event_amount;
    amounts_q2    <= amounts_q1;
    clear_valid_q <= clear_valid;
    clear_index_q <= clear_index;
    counts_q      <= counts;
  end

  // Counters start at zero, rise or saturate, and a clear empties them
  // The clear is spelled out in each property, because Verilator 5.052 samples a net declared
  // inside a generate loop after the clock edge's updates.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_count
    count_zero_after_reset :
    assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> counts[i] == '0);

    count_cleared :
    assert property (@(posedge clk) disable iff (checks_off)
        clear_valid && clear_index == INDEX_W'(i) |=> counts[i] == '0);

    count_never_decreases :
    assert property (@(posedge clk) disable iff (checks_off)
        !(clear_valid && clear_index == INDEX_W'(i)) |=> counts[i] >= $past(
        counts[i]
    ));

    count_saturates :
    assert property (@(posedge clk) disable iff (checks_off)
        counts[i] == '1 && !(clear_valid && clear_index == INDEX_W'(i)) |=> counts[i] == '1);

    // Count each event once, two cycles after it occurs
    count_exact :
    assert property (@(posedge clk) disable iff (checks_off)
        history_valid && !(clear_valid_q && clear_index_q == INDEX_W'(i))
        |-> counts[i] == expected_count(
        counts_q[i], events_q2[i], AMOUNT_MASK[i], amounts_q2[i]
    ));
  end

endmodule
