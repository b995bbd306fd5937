// Saturating event counters

module vhc_event_counters #(
    parameter  int unsigned                    NUM_COUNTERS = 32,
    parameter  int unsigned                    COUNT_W      = 32,
    parameter  int unsigned                    AMOUNT_W     = 1,
    parameter  logic        [NUM_COUNTERS-1:0] AMOUNT_MASK  = '0,
    localparam int unsigned                    INDEX_W      = $clog2(NUM_COUNTERS)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [NUM_COUNTERS-1:0]               event_pulse,
    input  logic [NUM_COUNTERS-1:0][AMOUNT_W-1:0] event_amount,
    input  logic                                  clear_valid,
    input  logic [     INDEX_W-1:0]               clear_index,
    output logic [NUM_COUNTERS-1:0][ COUNT_W-1:0] counts
);

  if (NUM_COUNTERS < 2) begin : g_count_check
    $error("vhc_event_counters: NUM_COUNTERS must be at least 2");
  end

  if (AMOUNT_W < 1 || AMOUNT_W > COUNT_W) begin : g_amount_check
    $error("vhc_event_counters: AMOUNT_W must be 1 to COUNT_W");
  end

  logic [NUM_COUNTERS-1:0] event_pulse_s1;
  logic [NUM_COUNTERS-1:0] clear_hit;

  // Register the events ahead of the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pulse_s1 <= '0;
    end else begin
      event_pulse_s1 <= event_pulse;
    end
  end

  // Decode the clearing index
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      clear_hit[i] = clear_valid && clear_index == INDEX_W'(i);
    end
  end

  // Count and saturate
  // A clear drops the registered event of the cycle before it, so an event in the cycle of the
  // clear is the first one counted after it.
  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_count
    logic [COUNT_W-1:0] count_q;
    logic [  COUNT_W:0] sum;

    if (AMOUNT_MASK[i]) begin : g_amount
      logic [AMOUNT_W-1:0] amount_s1;

      // Register the amount with its event
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          amount_s1 <= '0;
        end else if (event_pulse[i]) begin
          amount_s1 <= event_amount[i];
        end
      end

      assign sum = {1'b0, count_q} + (COUNT_W + 1)'(amount_s1);
    end else begin : g_one
      logic unused_amount;

      assign unused_amount = ^event_amount[i];
      assign sum = {1'b0, count_q} + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear_hit[i]) begin
        count_q <= '0;
      end else if (event_pulse_s1[i]) begin
        count_q <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end

    assign counts[i] = count_q;
  end

endmodule
