// Photon-counting register block checker

module vhc_pcd_ctrl_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned MAX_PIXELS  = 16384,
    parameter int unsigned COUNT_W     = 32
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   psel,
    input logic                                                   penable,
    input logic                                                   pwrite,
    input logic               [  PCD_APB_ADDR_W-1:0]              paddr,
    input logic               [  PCD_APB_DATA_W-1:0]              pwdata,
    input logic               [                 3:0]              pstrb,
    input logic               [  PCD_APB_DATA_W-1:0]              prdata,
    input logic                                                   pready,
    input logic                                                   pslverr,
    input logic                                                   irq,
    input logic                                                   ctrl_ingest_enable,
    input logic               [      PCD_GEOM_W-1:0]              ctrl_ingest_row_len,
    input logic               [      PCD_GEOM_W-1:0]              ctrl_ingest_num_rows,
    input logic               [PCD_RATE_SCALE_W-1:0]              ctrl_ingest_rate_scale,
    input logic                                                   ctrl_table_request_valid,
    input pcd_table_request_t                                     ctrl_table_request,
    input logic                                                   table_ctrl_response_valid,
    input logic               [  PCD_APB_DATA_W-1:0]              table_ctrl_rdata,
    input logic                                                   table_ctrl_error,
    input logic                                                   ingest_ctrl_view_open,
    input logic                                                   ingest_ctrl_idle,
    input logic                                                   table_ctrl_swap_pending,
    input logic                                                   table_ctrl_shadow_busy,
    input logic                                                   table_ctrl_active_valid,
    input logic                                                   table_ctrl_shadow_valid,
    input logic                                                   table_ctrl_active_set,
    input logic                                                   table_ctrl_empty,
    input logic                                                   egress_ctrl_empty,
    input logic               [  PCD_NUM_EVENTS-1:0]              events,
    input logic               [  PCD_NUM_EVENTS-1:0]              irq_status,
    input logic               [  PCD_NUM_EVENTS-1:0]              irq_enable,
    input logic               [  PCD_NUM_EVENTS-1:0][COUNT_W-1:0] counter_counts
);

  localparam int unsigned WORD_W = PCD_APB_ADDR_W - 2;
  localparam int unsigned ACCESS_CYCLES_MAX = PCD_TABLE_RESPONSE_MAX + 2;
  localparam int unsigned WAIT_W = $clog2(ACCESS_CYCLES_MAX + 1);
  localparam logic [WORD_W-1:0] COUNT_BASE_WORD = PCD_REG_COUNT_BASE[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] TABLE_FIRST_WORD = PCD_REG_TABLE_ID[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] TABLE_LAST_WORD = PCD_REG_TABLE_VALID[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] ROW_LEN_WORD = PCD_REG_ROW_LEN[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] NUM_ROWS_WORD = PCD_REG_NUM_ROWS[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] IRQ_STATUS_WORD = PCD_REG_IRQ_STATUS[PCD_APB_ADDR_W-1:2];
  localparam logic [63:0] PIXELS_LIMIT = 64'(MAX_PIXELS);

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
  function automatic logic [PCD_APB_DATA_W-1:0] widen_count(logic [COUNT_W-1:0] count);
    logic [PCD_APB_DATA_W-1:0] wide;
    wide = '0;
    wide[COUNT_W-1:0] = count;
    return wide;
  endfunction

  // Decode the access as the requester sees it
  logic [        WORD_W-1:0] word;
  logic                      table_group;
  logic                      partial_write;
  logic                      forwarded;
  logic                      count_hit;
  logic                      mapped;
  logic [              63:0] written_product;
  logic                      row_len_bad;
  logic                      num_rows_bad;
  logic                      write_done;
  logic [PCD_NUM_EVENTS-1:0] clear_mask;
  logic [PCD_NUM_EVENTS-1:0] count_clear;
  logic [              63:0] geometry_product;

  assign word = paddr[PCD_APB_ADDR_W-1:2];
  assign table_group = word >= TABLE_FIRST_WORD && word <= TABLE_LAST_WORD;
  assign partial_write = pwrite && pstrb != 4'hF;
  assign forwarded = table_group && !partial_write;
  assign count_hit = word >= COUNT_BASE_WORD && word < COUNT_BASE_WORD + WORD_W'(PCD_NUM_EVENTS);
  assign mapped = table_group || count_hit || word inside {
      PCD_REG_ID[PCD_APB_ADDR_W-1:2],
      PCD_REG_MAX_ROW_LEN[PCD_APB_ADDR_W-1:2],
      PCD_REG_MAX_PIXELS[PCD_APB_ADDR_W-1:2],
      PCD_REG_CTRL[PCD_APB_ADDR_W-1:2],
      PCD_REG_STATUS[PCD_APB_ADDR_W-1:2],
      ROW_LEN_WORD,
      NUM_ROWS_WORD,
      PCD_REG_RATE_SCALE[PCD_APB_ADDR_W-1:2],
      IRQ_STATUS_WORD,
      PCD_REG_IRQ_ENABLE[PCD_APB_ADDR_W-1:2]
  };

  // Judge a geometry write on all 32 bits against the other register, without overflow
  always_comb begin
    if (word == ROW_LEN_WORD) begin
      written_product = 64'(pwdata) * 64'(ctrl_ingest_num_rows);
    end else begin
      written_product = 64'(ctrl_ingest_row_len) * 64'(pwdata);
    end
  end

  assign row_len_bad = pwrite && word == ROW_LEN_WORD
      && (pwdata < PCD_ROW_LEN_MIN || pwdata > MAX_ROW_LEN || written_product > PIXELS_LIMIT);
  assign num_rows_bad = pwrite && word == NUM_ROWS_WORD
      && (pwdata < PCD_NUM_ROWS_MIN || written_product > PIXELS_LIMIT);
  assign write_done = pready && pwrite && !pslverr;
  assign clear_mask = (write_done && word == IRQ_STATUS_WORD) ? pwdata[PCD_NUM_EVENTS-1:0] : '0;
  assign geometry_product = 64'(ctrl_ingest_row_len) * 64'(ctrl_ingest_num_rows);

  always_comb begin
    for (int i = 0; i < PCD_NUM_EVENTS; i++) begin
      count_clear[i] = write_done && word == COUNT_BASE_WORD + WORD_W'(i);
    end
  end

  // Track the access phase: its first cycle, its wait count and its table request
  logic              waiting_q;
  logic [WAIT_W-1:0] waited_q;
  logic              requested_q;
  logic              first_access;

  assign first_access = psel && penable && !waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q   <= 1'b0;
      waited_q    <= '0;
      requested_q <= 1'b0;
    end else begin
      waiting_q <= psel && penable && !pready;
      if (psel && penable && !pready) begin
        waited_q <= (waited_q == '1) ? waited_q : waited_q + 1'b1;
      end else begin
        waited_q <= '0;
      end
      if (pready) begin
        requested_q <= 1'b0;
      end else if (ctrl_table_request_valid) begin
        requested_q <= 1'b1;
      end
    end
  end

  // Keep two cycles of events and clears
  // A property that looks one cycle back starts in the second cycle after reset, since the
  // units' events in the last reset cycle never reach the interrupt status.
  logic [               1:0]              reset_history;
  logic                                   past_valid;
  logic                                   history_valid;
  logic [PCD_NUM_EVENTS-1:0]              events_q1;
  logic [PCD_NUM_EVENTS-1:0]              events_q2;
  logic [PCD_NUM_EVENTS-1:0]              count_clear_q1;
  logic [PCD_NUM_EVENTS-1:0][COUNT_W-1:0] counts_q1;
  logic [PCD_NUM_EVENTS-1:0]              irq_status_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_history <= '0;
    end else begin
      reset_history <= {reset_history[0], 1'b1};
    end
  end

  assign past_valid = reset_history[0];
  assign history_valid = reset_history[1];

  always_ff @(posedge clk) begin
    events_q1      <= events;
    events_q2      <= events_q1;
    count_clear_q1 <= count_clear;
    counts_q1      <= counter_counts;
  end

  // An event that arrives with a clear survives it
  assign irq_status_expected = (irq_status & ~clear_mask) | events;

  // Outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        pready,
        pslverr,
        irq,
        ctrl_ingest_enable,
        ctrl_ingest_row_len,
        ctrl_ingest_num_rows,
        ctrl_ingest_rate_scale,
        ctrl_table_request_valid
      }
  ));

  prdata_known :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> !$isunknown(prdata));

  request_known :
  assert property (@(posedge clk) disable iff (checks_off) ctrl_table_request_valid |-> !$isunknown(
      ctrl_table_request
  ));

  // A table request may show in reset while the bus holds an access, and the table unit, which
  // is in the same reset, ignores it. The access is forwarded again in its first cycle after reset.
  quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready && !pslverr && !irq
      && prdata == '0);

  // Requester holds the access until it completes
  access_held :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // Ready only in the access phase, for one cycle, never in the first
  ready_only_in_access :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> psel && penable);

  ready_one_cycle :
  assert property (@(posedge clk) disable iff (checks_off) pready |=> !pready);

  wait_in_first_cycle :
  assert property (@(posedge clk) disable iff (checks_off) first_access |-> !pready);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (checks_off) pslverr |-> pready);

  // Complete a local access in its second cycle, a table access within its eighth
  local_in_second_cycle :
  assert property (@(posedge clk) disable iff (checks_off) first_access && !forwarded |=> pready);

  ready_within_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      psel && penable && waited_q >= WAIT_W'(ACCESS_CYCLES_MAX - 1) |-> pready);

  // One table request per table access, in its first cycle, and none for anything else
  request_only_first_cycle :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid |-> first_access && forwarded);

  request_for_table_access :
  assert property (@(posedge clk) disable iff (checks_off)
      first_access && forwarded |-> ctrl_table_request_valid);

  request_once :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid |-> !requested_q);

  request_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid |-> ctrl_table_request.write == pwrite
      && ctrl_table_request.addr == {word, 2'b00} && ctrl_table_request.wdata == pwdata);

  // Complete a table access in the cycle after its response, with its answer
  table_answer_after_response :
  assert property (@(posedge clk) disable iff (checks_off) pready && requested_q |-> $past(
      table_ctrl_response_valid
  ));

  table_waits_for_response :
  assert property (@(posedge clk) disable iff (checks_off)
      requested_q && !table_ctrl_response_valid |=> !pready);

  table_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      requested_q && table_ctrl_response_valid |=> pready && pslverr == $past(
      table_ctrl_error
  ) && prdata == ((pwrite || $past(
      table_ctrl_error
  )) ? '0 : $past(
      table_ctrl_rdata
  )));

  response_only_for_request :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_response_valid |-> requested_q);

  // Error rules
  partial_write_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && partial_write |-> pslverr);

  unmapped_refused :
  assert property (@(posedge clk) disable iff (checks_off) pready && !mapped |-> pslverr);

  geometry_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && (row_len_bad || num_rows_bad) |-> pslverr);

  local_accepted :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && mapped && !table_group && !row_len_bad && !num_rows_bad && !partial_write
      |-> !pslverr);

  refused_read_zero :
  assert property (@(posedge clk) disable iff (checks_off) pready && !pwrite && pslverr |-> prdata == '0);

  // Geometry always within its rules
  row_len_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_ingest_row_len >= PCD_GEOM_W'(PCD_ROW_LEN_MIN)
      && ctrl_ingest_row_len <= PCD_GEOM_W'(MAX_ROW_LEN));

  num_rows_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_ingest_num_rows >= PCD_GEOM_W'(PCD_NUM_ROWS_MIN));

  geometry_within_pixels :
  assert property (@(posedge clk) disable iff (checks_off) geometry_product <= PIXELS_LIMIT);

  // Settings change only by a completed write, which they then hold
  settings_only_by_write :
  assert property (@(posedge clk) disable iff (checks_off) !write_done |=> $stable(
      {
        ctrl_ingest_enable,
        ctrl_ingest_row_len,
        ctrl_ingest_num_rows,
        ctrl_ingest_rate_scale,
        irq_enable
      }
  ));

  ctrl_written :
  assert property (@(posedge clk) disable iff (checks_off)
      write_done && word == PCD_REG_CTRL[PCD_APB_ADDR_W-1:2]
      |=> ctrl_ingest_enable == $past(
      pwdata[PCD_CTRL_ENABLE]
  ));

  row_len_written :
  assert property (@(posedge clk) disable iff (checks_off) write_done && word == ROW_LEN_WORD |=> ctrl_ingest_row_len == $past(
      pwdata[PCD_GEOM_W-1:0]
  ));

  num_rows_written :
  assert property (@(posedge clk) disable iff (checks_off) write_done && word == NUM_ROWS_WORD |=> ctrl_ingest_num_rows == $past(
      pwdata[PCD_GEOM_W-1:0]
  ));

  rate_scale_written :
  assert property (@(posedge clk) disable iff (checks_off)
      write_done && word == PCD_REG_RATE_SCALE[PCD_APB_ADDR_W-1:2]
      |=> ctrl_ingest_rate_scale == $past(
      pwdata[PCD_RATE_SCALE_W-1:0]
  ));

  // Reads return the register as it stood in the first access cycle
  id_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_ID[PCD_APB_ADDR_W-1:2] |-> prdata == PCD_ID_VALUE);

  build_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_MAX_ROW_LEN[PCD_APB_ADDR_W-1:2] |-> prdata == MAX_ROW_LEN);

  pixels_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_MAX_PIXELS[PCD_APB_ADDR_W-1:2] |-> prdata == MAX_PIXELS);

  ctrl_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_CTRL[PCD_APB_ADDR_W-1:2]
      |-> prdata == PCD_APB_DATA_W'($past(
      ctrl_ingest_enable
  )));

  geometry_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && (word == ROW_LEN_WORD || word == NUM_ROWS_WORD)
      |-> prdata == PCD_APB_DATA_W'(word == ROW_LEN_WORD ? $past(
      ctrl_ingest_row_len
  ) : $past(
      ctrl_ingest_num_rows
  )));

  rate_scale_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_RATE_SCALE[PCD_APB_ADDR_W-1:2]
      |-> prdata == PCD_APB_DATA_W'($past(
      ctrl_ingest_rate_scale
  )));

  irq_enable_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_IRQ_ENABLE[PCD_APB_ADDR_W-1:2]
      |-> prdata == PCD_APB_DATA_W'($past(
      irq_enable
  )));

  irq_status_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == IRQ_STATUS_WORD |-> prdata == PCD_APB_DATA_W'($past(
      irq_status
  )));

  status_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && word == PCD_REG_STATUS[PCD_APB_ADDR_W-1:2]
      |-> prdata == PCD_APB_DATA_W'($past(
      {
        table_ctrl_active_set,
        ingest_ctrl_view_open,
        table_ctrl_shadow_valid,
        table_ctrl_active_valid,
        table_ctrl_shadow_busy,
        table_ctrl_swap_pending,
        ingest_ctrl_idle && table_ctrl_empty && egress_ctrl_empty
      }
  )));

  // Count a refusal for every access that gets pslverr
  refused_event_rule :
  assert property (@(posedge clk) disable iff (checks_off)
      events[PCD_EV_REFUSED] == (pready && pslverr));

  // Interrupt status follows events and clears, and irq follows the status one cycle later
  irq_status_next :
  assert property (@(posedge clk) disable iff (checks_off) past_valid |-> irq_status == $past(
      irq_status_expected
  ));

  irq_follows :
  assert property (@(posedge clk) disable iff (checks_off) past_valid |-> irq == $past(
      |(irq_status & irq_enable)
  ));

  // Counters count each event once, saturate, and restart at a clearing write
  for (genvar i = 0; i < PCD_NUM_EVENTS; i++) begin : g_count
    count_cleared :
    assert property (@(posedge clk) disable iff (checks_off) count_clear[i] |=> counter_counts[i] == '0);

    count_exact :
    assert property (@(posedge clk) disable iff (checks_off)
        history_valid && !count_clear_q1[i]
        |-> counter_counts[i] == count_step(
        counts_q1[i], events_q2[i]
    ));

    count_saturates :
    assert property (@(posedge clk) disable iff (checks_off)
        counter_counts[i] == '1 && !count_clear[i] |=> counter_counts[i] == '1);

    count_read :
    assert property (@(posedge clk) disable iff (checks_off)
        pready && !pwrite && word == COUNT_BASE_WORD + WORD_W'(i)
        |-> prdata == widen_count(
        $past(counter_counts[i])
    ));

    count_zero_after_reset :
    assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> counter_counts[i] == '0);
  end

  // Interesting cases
  geometry_refused_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      pready && pslverr && (row_len_bad || num_rows_bad));

  product_refused_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      pready && pslverr && word == ROW_LEN_WORD && pwdata <= MAX_ROW_LEN && pwdata >= 2);

  table_refused_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && requested_q && pslverr);

  table_write_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && requested_q && pwrite);

  table_partial_write_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && table_group && partial_write);

  clear_meets_event_cover :
  cover property (@(posedge clk) disable iff (checks_off) |(count_clear & events));

  irq_clear_meets_event_cover :
  cover property (@(posedge clk) disable iff (checks_off) |(clear_mask & events));

  count_saturated_cover :
  cover property (@(posedge clk) disable iff (checks_off) counter_counts[PCD_EV_REFUSED] == '1);

  irq_cover :
  cover property (@(posedge clk) disable iff (checks_off) irq);

endmodule
