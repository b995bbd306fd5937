// Compressor register block checker

module vhc_pc_ctrl_chk
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256,
    parameter int unsigned COUNT_W     = 32
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic [PC_APB_ADDR_W-1:0]              paddr,
    input logic [PC_APB_DATA_W-1:0]              pwdata,
    input logic [              3:0]              pstrb,
    input logic [PC_APB_DATA_W-1:0]              prdata,
    input logic                                  pready,
    input logic                                  pslverr,
    input logic                                  irq,
    input logic                                  ctrl_frame_enable,
    input logic                                  ctrl_frame_force_raw,
    input logic [ PC_ROW_LEN_W-1:0]              ctrl_frame_row_len,
    input logic                                  frame_ctrl_view_open,
    input logic                                  frame_ctrl_dropping,
    input logic                                  egress_ctrl_empty,
    input logic [PC_NUM_EVENTS-1:0]              unit_ctrl_events,
    input logic [PC_NUM_EVENTS-1:0]              irq_status,
    input logic [PC_NUM_EVENTS-1:0]              irq_enable,
    input logic [PC_NUM_EVENTS-1:0][COUNT_W-1:0] counter_counts
);

  localparam int unsigned WORD_W = PC_APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] COUNT_BASE_WORD = PC_REG_COUNT_BASE[PC_APB_ADDR_W-1:2];
  localparam logic [PC_APB_DATA_W-1:0] CTRL_FIELDS = (1 << PC_CTRL_ENABLE) | (1 << PC_CTRL_FORCE_RAW);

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
  function automatic logic [COUNT_W-1:0] count_step(logic [COUNT_W-1:0] count, logic counted);
    return (counted && count != '1) ? count + 1'b1 : count;
  endfunction

  // Zero-extend a count to the bus width
  function automatic logic [PC_APB_DATA_W-1:0] widen_count(logic [COUNT_W-1:0] count);
    logic [PC_APB_DATA_W-1:0] wide;
    wide = '0;
    wide[COUNT_W-1:0] = count;
    return wide;
  endfunction

  // Decode the access as the requester sees it
  logic [       WORD_W-1:0] word;
  logic                     count_hit;
  logic                     mapped;
  logic                     row_len_bad;
  logic                     write_done;
  logic [PC_NUM_EVENTS-1:0] clear_mask;
  logic [PC_NUM_EVENTS-1:0] count_clear;

  assign word = paddr[PC_APB_ADDR_W-1:2];
  assign count_hit = word >= COUNT_BASE_WORD && word < COUNT_BASE_WORD + WORD_W'(PC_NUM_EVENTS);
  assign mapped = count_hit || word inside {
      PC_REG_ID[PC_APB_ADDR_W-1:2],
      PC_REG_BUILD[PC_APB_ADDR_W-1:2],
      PC_REG_CTRL[PC_APB_ADDR_W-1:2],
      PC_REG_ROW_LEN[PC_APB_ADDR_W-1:2],
      PC_REG_STATUS[PC_APB_ADDR_W-1:2],
      PC_REG_IRQ_STATUS[PC_APB_ADDR_W-1:2],
      PC_REG_IRQ_ENABLE[PC_APB_ADDR_W-1:2]
  };
  assign row_len_bad = pwrite && word == PC_REG_ROW_LEN[PC_APB_ADDR_W-1:2]
      && (pwdata < PC_ROW_LEN_MIN || pwdata > MAX_ROW_LEN);
  assign write_done = pready && pwrite && !pslverr;
  assign clear_mask = (write_done && word == PC_REG_IRQ_STATUS[PC_APB_ADDR_W-1:2]) ?
      pwdata[PC_NUM_EVENTS-1:0] : '0;

  always_comb begin
    for (int i = 0; i < PC_NUM_EVENTS; i++) begin
      count_clear[i] = write_done && word == COUNT_BASE_WORD + WORD_W'(i);
    end
  end

  // Keep two cycles of events and clears
  logic [              1:0]              reset_history;
  logic                                  history_valid;
  logic [PC_NUM_EVENTS-1:0]              events_q1;
  logic [PC_NUM_EVENTS-1:0]              events_q2;
  logic [PC_NUM_EVENTS-1:0]              count_clear_q1;
  logic [PC_NUM_EVENTS-1:0][COUNT_W-1:0] counts_q1;
  logic [PC_NUM_EVENTS-1:0]              irq_status_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_history <= '0;
    end else begin
      reset_history <= {reset_history[0], 1'b1};
    end
  end

  assign history_valid = reset_history[1];

  always_ff @(posedge clk) begin
    events_q1      <= unit_ctrl_events;
    events_q2      <= events_q1;
    count_clear_q1 <= count_clear;
    counts_q1      <= counter_counts;
  end

  // An event that arrives with a clear survives it
  assign irq_status_expected = (irq_status & ~clear_mask) | unit_ctrl_events;

  // Outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {pready, pslverr, irq, ctrl_frame_enable, ctrl_frame_force_raw, ctrl_frame_row_len}
  ));

  prdata_known :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> !$isunknown(prdata));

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

  quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready && !pslverr && !irq
      && prdata == '0);

  // Error rules
  partial_write_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && pwrite && pstrb != 4'hF |-> pslverr);

  unmapped_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && !mapped |-> pslverr);

  row_len_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && row_len_bad |-> pslverr);

  mapped_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && mapped && !row_len_bad && !(pwrite && pstrb != 4'hF) |-> !pslverr);

  refused_read_zero :
  assert property (@(posedge clk) disable iff (checks_off) pready && !pwrite && pslverr |-> prdata == '0);

  // Settings change only by a completed write, which they then hold
  settings_only_by_write :
  assert property (@(posedge clk) disable iff (checks_off) !write_done |=> $stable(
      {ctrl_frame_enable, ctrl_frame_force_raw, ctrl_frame_row_len, irq_enable}
  ));

  row_len_at_least_min :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_frame_row_len >= PC_ROW_LEN_W'(PC_ROW_LEN_MIN));

  // The field cannot hold more than 4095, so the upper bound is checked only below it
  if (MAX_ROW_LEN < 2 ** PC_ROW_LEN_W - 1) begin : g_row_len_max
    row_len_at_most_max :
    assert property (@(posedge clk) disable iff (checks_off)
        ctrl_frame_row_len <= PC_ROW_LEN_W'(MAX_ROW_LEN));
  end

  row_len_written :
  assert property (@(posedge clk) disable iff (checks_off)
      write_done && word == PC_REG_ROW_LEN[PC_APB_ADDR_W-1:2]
      |=> ctrl_frame_row_len == $past(
      pwdata[PC_ROW_LEN_W-1:0]
  ));

  ctrl_written :
  assert property (@(posedge clk) disable iff (checks_off)
      write_done && word == PC_REG_CTRL[PC_APB_ADDR_W-1:2]
      |=> ctrl_frame_enable == $past(
      pwdata[PC_CTRL_ENABLE]
  ) && ctrl_frame_force_raw == $past(
      pwdata[PC_CTRL_FORCE_RAW]
  ));

  // Reads return the register as it stood in the first access cycle
  id_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_ID[PC_APB_ADDR_W-1:2] |-> prdata == PC_ID_VALUE);

  build_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_BUILD[PC_APB_ADDR_W-1:2]
      |-> prdata == ((COUNT_W << 16) | MAX_ROW_LEN));

  settings_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_ROW_LEN[PC_APB_ADDR_W-1:2]
      |-> prdata == PC_APB_DATA_W'($past(
      ctrl_frame_row_len
  )));

  ctrl_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_CTRL[PC_APB_ADDR_W-1:2]
      |-> prdata[PC_CTRL_ENABLE] == $past(
      ctrl_frame_enable
  ) && prdata[PC_CTRL_FORCE_RAW] == $past(
      ctrl_frame_force_raw
  ) && (prdata & ~CTRL_FIELDS) == '0);

  irq_enable_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_IRQ_ENABLE[PC_APB_ADDR_W-1:2]
      |-> prdata == PC_APB_DATA_W'($past(
      irq_enable
  )));

  // The top-level checker holds IDLE to the reservations, and these bits to their units
  status_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_STATUS[PC_APB_ADDR_W-1:2]
      |-> prdata[PC_STATUS_VIEW_OPEN] == $past(
      frame_ctrl_view_open
  ) && prdata[PC_STATUS_DROPPING] == $past(
      frame_ctrl_dropping
  ) && prdata[PC_STATUS_OUTPUT_EMPTY] == $past(
      egress_ctrl_empty
  ) && prdata[PC_APB_DATA_W-1:PC_STATUS_IDLE+1] == '0);

  irq_status_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PC_REG_IRQ_STATUS[PC_APB_ADDR_W-1:2]
      |-> prdata == PC_APB_DATA_W'($past(
      irq_status
  )));

  // Interrupt status follows events and clears, and irq follows the status
  irq_status_next :
  assert property (@(posedge clk) disable iff (checks_off) irq_status == $past(
      irq_status_expected
  ));

  irq_follows :
  assert property (@(posedge clk) disable iff (checks_off) irq == $past(
      |(irq_status & irq_enable)
  ));

  // Counters count each event once, saturate, and restart at a clearing write
  for (genvar i = 0; i < PC_NUM_EVENTS; i++) begin : g_count
    count_cleared :
    assert property (@(posedge clk) disable iff (checks_off) count_clear[i] |=> counter_counts[i] == '0);

    count_exact :
    assert property (@(posedge clk) disable iff (checks_off)
        history_valid && !count_clear_q1[i]
        |-> counter_counts[i] == count_step(
        counts_q1[i], events_q2[i]
    ));

    count_read :
    assert property (@(posedge clk) disable iff (checks_off)
        pready && !pwrite && word == COUNT_BASE_WORD + WORD_W'(i)
        |-> prdata == widen_count(
        $past(counter_counts[i])
    ));

    count_zero_after_reset :
    assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> counter_counts[i] == '0);

    count_saturated_cover :
    cover property (@(posedge clk) disable iff (checks_off) counter_counts[i] == '1);
  end

  // A counter cleared in the cycle of its event, one cover per event
  // The covers of a generate loop share one count in the simulator, so these are written out.
  clear_meets_view_in_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_VIEW_IN] && unit_ctrl_events[PC_EV_VIEW_IN]);

  clear_meets_packet_out_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_PACKET_OUT] && unit_ctrl_events[PC_EV_PACKET_OUT]);

  clear_meets_view_dropped_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_VIEW_DROPPED] && unit_ctrl_events[PC_EV_VIEW_DROPPED]);

  clear_meets_no_trailer_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_NO_TRAILER] && unit_ctrl_events[PC_EV_NO_TRAILER]);

  clear_meets_long_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_LONG] && unit_ctrl_events[PC_EV_LONG]);

  clear_meets_orphan_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_ORPHAN] && unit_ctrl_events[PC_EV_ORPHAN]);

  clear_meets_sample_in_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_SAMPLE_IN] && unit_ctrl_events[PC_EV_SAMPLE_IN]);

  clear_meets_word_out_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_WORD_OUT] && unit_ctrl_events[PC_EV_WORD_OUT]);

  clear_meets_escape_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_ESCAPE] && unit_ctrl_events[PC_EV_ESCAPE]);

  clear_meets_block_zero_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_BLOCK_ZERO] && unit_ctrl_events[PC_EV_BLOCK_ZERO]);

  clear_meets_block_raw_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_BLOCK_RAW] && unit_ctrl_events[PC_EV_BLOCK_RAW]);

  clear_meets_block_rice_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      count_clear[PC_EV_BLOCK_RICE] && unit_ctrl_events[PC_EV_BLOCK_RICE]);

  // A status bit cleared in the cycle of its event
  irq_clear_meets_view_in_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_VIEW_IN] && unit_ctrl_events[PC_EV_VIEW_IN]);

  irq_clear_meets_packet_out_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_PACKET_OUT] && unit_ctrl_events[PC_EV_PACKET_OUT]);

  irq_clear_meets_view_dropped_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_VIEW_DROPPED] && unit_ctrl_events[PC_EV_VIEW_DROPPED]);

  irq_clear_meets_no_trailer_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_NO_TRAILER] && unit_ctrl_events[PC_EV_NO_TRAILER]);

  irq_clear_meets_long_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_LONG] && unit_ctrl_events[PC_EV_LONG]);

  irq_clear_meets_orphan_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_ORPHAN] && unit_ctrl_events[PC_EV_ORPHAN]);

  irq_clear_meets_sample_in_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_SAMPLE_IN] && unit_ctrl_events[PC_EV_SAMPLE_IN]);

  irq_clear_meets_word_out_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_WORD_OUT] && unit_ctrl_events[PC_EV_WORD_OUT]);

  irq_clear_meets_escape_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_ESCAPE] && unit_ctrl_events[PC_EV_ESCAPE]);

  irq_clear_meets_block_zero_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_BLOCK_ZERO] && unit_ctrl_events[PC_EV_BLOCK_ZERO]);

  irq_clear_meets_block_raw_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_BLOCK_RAW] && unit_ctrl_events[PC_EV_BLOCK_RAW]);

  irq_clear_meets_block_rice_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      clear_mask[PC_EV_BLOCK_RICE] && unit_ctrl_events[PC_EV_BLOCK_RICE]);

  // Interesting cases
  row_len_refused_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && row_len_bad);

  partial_write_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && pwrite && pstrb != 4'hF);

  unmapped_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && !mapped);

  irq_cover :
  cover property (@(posedge clk) disable iff (checks_off) irq);

endmodule
