// Event counter proof harness

module counters_fv
  import vhc_pkg::*;
#(
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned INDEX_W = $clog2(EVENTS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input events_t               event_pulse,
    input logic    [ VIEW_W-1:0] missing_count,
    input logic                  clear_valid,
    input logic    [INDEX_W-1:0] clear_index
);

  localparam logic [COUNT_W-1:0] FULL = '1;
  localparam events_t AMOUNT_MASK = '{missing: 1'b1, default: 1'b0};

  logic [ EVENTS-1:0][ VIEW_W-1:0] amounts;
  logic [ EVENTS-1:0][COUNT_W-1:0] counts;
  logic                            reset_done = 1'b0;
  logic [        1:0]              active;
  logic [ EVENTS-1:0]              event_q1;
  logic [ EVENTS-1:0]              event_q2;
  logic [ VIEW_W-1:0]              missing_q1;
  logic [ VIEW_W-1:0]              missing_q2;
  logic                            clear_valid_q;
  logic [INDEX_W-1:0]              clear_index_q;
  logic [ EVENTS-1:0][COUNT_W-1:0] counts_q;

  // Build the bank as the register block does, with MISSING adding its count
  always_comb begin
    amounts = '0;
    amounts[EVT_MISSING] = missing_count;
  end

  vhc_event_counters #(
      .NUM_COUNTERS(EVENTS),
      .COUNT_W     (COUNT_W),
      .AMOUNT_W    (VIEW_W),
      .AMOUNT_MASK (AMOUNT_MASK)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_pulse (event_pulse),
      .event_amount(amounts),
      .clear_valid (clear_valid),
      .clear_index (clear_index),
      .counts      (counts)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Keep two cycles of inputs and one of counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= '0;
      event_q1   <= '0;
      event_q2   <= '0;
      missing_q1 <= '0;
      missing_q2 <= '0;
    end else begin
      active     <= {active[0], 1'b1};
      event_q1   <= event_pulse;
      event_q2   <= event_q1;
      missing_q1 <= missing_count;
      missing_q2 <= missing_q1;
    end
    clear_valid_q <= rst_n && clear_valid;
    clear_index_q <= clear_index;
    counts_q      <= counts;
  end

  for (genvar i = 0; i < EVENTS; i++) begin : g_counter
    logic               cleared;
    logic [  COUNT_W:0] amount;
    logic [  COUNT_W:0] sum;
    logic [COUNT_W-1:0] expected;

    // Expect the event of two cycles ago, saturated at all ones
    assign cleared = clear_valid_q && (clear_index_q == INDEX_W'(i));
    assign amount = !event_q2[i] ? '0
        : (i == EVT_MISSING) ? (COUNT_W + 1)'(missing_q2) : (COUNT_W + 1)'(1);
    assign sum = {1'b0, counts_q[i]} + amount;
    assign expected = sum[COUNT_W] ? FULL : sum[COUNT_W-1:0];

    always_comb begin
      // Start from zero and clear to zero
      if (rst_n && !active[0]) begin
        assert (counts[i] == '0);
      end

      if (rst_n && active[0] && cleared) begin
        assert (counts[i] == '0);
      end

      // Count exactly the events otherwise
      if (rst_n && active[1] && !cleared) begin
        assert (counts[i] == expected);
        assert (counts[i] >= counts_q[i]);
        assert (!(counts_q[i] == FULL) || (counts[i] == FULL));
      end
    end
  end

endmodule
