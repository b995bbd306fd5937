// Register block checker

module vhc_ctrl_chk
  import vhc_pkg::*;
#(
    parameter  int unsigned NUM_SETS      = 1,
    localparam int unsigned COUNT_W       = 32,
    localparam int unsigned COUNT_INDEX_W = $clog2(EVENTS)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      psel,
    input logic                                      penable,
    input logic                                      pwrite,
    input logic     [   APB_ADDR_W-1:0]              paddr,
    input logic     [   APB_DATA_W-1:0]              pwdata,
    input logic     [              3:0]              pstrb,
    input logic     [   APB_DATA_W-1:0]              prdata,
    input logic                                      pready,
    input logic                                      pslverr,
    input cfg_t                                      ctrl_cfg,
    input logic                                      ctrl_table_swap_valid,
    input tbl_vec_t                                  ctrl_table_swap_tables,
    input logic                                      ctrl_table_complete_valid,
    input tbl_vec_t                                  ctrl_table_complete_tables,
    input logic                                      ctrl_capture_arm,
    input logic                                      ctrl_capture_abort,
    input events_t                                   unit_ctrl_events,
    input logic     [       VIEW_W-1:0]              ingest_ctrl_missing,
    input logic                                      counter_clear_valid,
    input logic     [COUNT_INDEX_W-1:0]              counter_clear_index,
    input logic     [       EVENTS-1:0][COUNT_W-1:0] counter_counts,
    input logic     [   APB_DATA_W-1:0]              irq_status,
    input logic     [   APB_DATA_W-1:0]              irq_enable,
    input logic                                      irq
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

  // Add to a counter, saturating at all ones
  function automatic logic [COUNT_W-1:0] saturating_add(logic [COUNT_W-1:0] count,
                                                        logic [COUNT_W-1:0] amount);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Amount that event vector adds to counter index
  function automatic logic [COUNT_W-1:0] event_amount(int index, events_t events,
                                                      logic [VIEW_W-1:0] missing);
    if (!events[index]) begin
      return '0;
    end
    return (index == EVT_MISSING) ? COUNT_W'(missing) : COUNT_W'(1'b1);
  endfunction

  // Keep two cycles of events and one of counts
  logic                                     history_valid;
  logic    [              1:0]              reset_history;
  events_t                                  events_q1;
  events_t                                  events_q2;
  logic    [       VIEW_W-1:0]              missing_q1;
  logic    [       VIEW_W-1:0]              missing_q2;
  logic                                     clear_valid_q;
  logic    [COUNT_INDEX_W-1:0]              clear_index_q;
  logic    [       EVENTS-1:0][COUNT_W-1:0] counts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_history <= '0;
    end else begin
      reset_history <= {reset_history[0], 1'b1};
    end
  end

  assign history_valid = reset_history[1];

  always_ff @(posedge clk) begin
    events_q1     <= unit_ctrl_events;
    events_q2     <= events_q1;
    missing_q1    <= ingest_ctrl_missing;
    missing_q2    <= missing_q1;
    clear_valid_q <= counter_clear_valid;
    clear_index_q <= counter_clear_index;
    counts_q      <= counter_counts;
  end

  localparam tbl_vec_t TABLE_EXISTS = (NUM_SETS > 1) ? 5'b11111 : 5'b10011;

  // Outputs known out of reset
  pready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(pready));

  pslverr_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(pslverr));

  prdata_known :
  assert property (@(posedge clk) disable iff (checks_off) pready && !pwrite |-> !$isunknown(
      prdata
  ));

  pulses_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {ctrl_table_swap_valid, ctrl_table_complete_valid, ctrl_capture_arm, ctrl_capture_abort, irq}
  ));

  cfg_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ctrl_cfg));

  // Requester holds the access until it completes
  access_held :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // One wait state
  ready_only_in_access :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> psel && penable);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (checks_off) pslverr |-> pready);

  wait_in_first_cycle :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !$past(
      psel && penable
  ) |-> !pready);

  ready_in_second_cycle :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !pready |=> pready);

  ready_one_cycle :
  assert property (@(posedge clk) disable iff (checks_off) pready |=> !pready);

  ready_low_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready && !pslverr && !irq);

  // Partial strobe refused
  partial_write_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && pwrite && pstrb != 4'hF |-> pslverr);

  // Configuration changes only after a completed write
  cfg_written_only_by_write :
  assert property (@(posedge clk) disable iff (checks_off) !(pready && pwrite && !pslverr) |=> $stable(
      ctrl_cfg
  ));

  interval_odd :
  assert property (@(posedge clk) disable iff (checks_off) ctrl_cfg.trk_interval[0]);

  // Command pulses last one cycle and name only existing tables
  swap_pulse :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_swap_valid |-> pready && (ctrl_table_swap_tables & ~TABLE_EXISTS) == '0
      && ctrl_table_swap_tables != '0);

  complete_pulse :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_complete_valid |-> pready && (ctrl_table_complete_tables & ~TABLE_EXISTS) == '0
      && ctrl_table_complete_tables != '0);

  capture_pulse :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_capture_arm || ctrl_capture_abort |-> pready && pwrite && !pslverr);

  // Counters rise or saturate, and a clear empties them
  // The clear is spelled out in each property, because Verilator 5.052 sampled a net
  // declared inside this loop after the clock edge's updates and missed the clear.
  for (genvar i = 0; i < EVENTS; i++) begin : g_count
    count_never_decreases :
    assert property (@(posedge clk) disable iff (checks_off)
        !(counter_clear_valid && counter_clear_index == COUNT_INDEX_W'(i))
        |=> counter_counts[i] >= $past(
        counter_counts[i]
    ));

    count_cleared :
    assert property (@(posedge clk) disable iff (checks_off)
        counter_clear_valid && counter_clear_index == COUNT_INDEX_W'(i) |=> counter_counts[i] == '0);

    // Each event is counted once, two cycles after it occurs
    count_exact :
    assert property (@(posedge clk) disable iff (checks_off)
        history_valid && !(clear_valid_q && clear_index_q == COUNT_INDEX_W'(i))
        |-> counter_counts[i] == saturating_add(
        counts_q[i], event_amount(i, events_q2, missing_q2)
    ));

    count_saturates :
    assert property (@(posedge clk) disable iff (checks_off)
        counter_counts[i] == '1 && !(counter_clear_valid && counter_clear_index == COUNT_INDEX_W'(i))
        |=> counter_counts[i] == '1);

    count_zero_after_reset :
    assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> counter_counts[i] == '0);
  end

  // Interrupt follows the registered status and enable
  irq_raised :
  assert property (@(posedge clk) disable iff (checks_off) |(irq_status & irq_enable) |=> irq);

  irq_lowered :
  assert property (@(posedge clk) disable iff (checks_off) !(|(irq_status & irq_enable)) |=> !irq);

endmodule
