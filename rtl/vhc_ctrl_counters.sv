// Event counters

module vhc_ctrl_counters
  import vhc_pkg::*;
#(
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned INDEX_W = $clog2(EVENTS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  events_t                            event_pulse,
    input  logic    [ VIEW_W-1:0]              missing_count,
    input  logic                               clear_valid,
    input  logic    [INDEX_W-1:0]              clear_index,
    output logic    [ EVENTS-1:0][COUNT_W-1:0] counts
);

  logic [EVENTS-1:0] event_pulse_s1;
  logic [VIEW_W-1:0] missing_count_s1;
  logic [EVENTS-1:0] clear_hit;

  // Register the event vector ahead of the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pulse_s1 <= '0;
    end else begin
      event_pulse_s1 <= event_pulse;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_count_s1 <= '0;
    end else if (event_pulse[EVT_MISSING]) begin
      missing_count_s1 <= missing_count;
    end
  end

  // Decode the clearing write
  always_comb begin
    clear_hit = '0;
    if (clear_valid) begin
      clear_hit[clear_index] = 1'b1;
    end
  end

  // Count and saturate
  // A clear drops the registered event of the cycle before the write, so an event in the
  // cycle of the clearing write is the first one counted after it.
  for (genvar i = 0; i < EVENTS; i++) begin : g_count
    logic [COUNT_W-1:0] count_q;
    logic [COUNT_W-1:0] count_next;

    if (i == EVT_MISSING) begin : g_add
      logic [COUNT_W:0] sum;

      assign sum = {1'b0, count_q} + (COUNT_W + 1)'(missing_count_s1);
      assign count_next = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    end else begin : g_increment
      assign count_next = (&count_q) ? count_q : count_q + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear_hit[i]) begin
        count_q <= '0;
      end else if (event_pulse_s1[i]) begin
        count_q <= count_next;
      end
    end

    assign counts[i] = count_q;
  end

endmodule
