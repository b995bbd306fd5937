// Photon-counting input framing checker

module vhc_pcd_ingest_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned MAX_PIXELS  = 16384,
    parameter int unsigned CREDIT_W    = 7
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_axis_tvalid,
    input logic                                s_axis_tready,
    input logic         [        PCD_IN_W-1:0] s_axis_tdata,
    input logic                                s_axis_tuser,
    input logic                                s_axis_tlast,
    input logic                                ctrl_ingest_enable,
    input logic         [      PCD_GEOM_W-1:0] ctrl_ingest_row_len,
    input logic         [      PCD_GEOM_W-1:0] ctrl_ingest_num_rows,
    input logic         [PCD_RATE_SCALE_W-1:0] ctrl_ingest_rate_scale,
    input logic                                table_ingest_set,
    input logic                                table_ingest_set_valid,
    input logic                                ingest_table_header,
    input logic                                stencil_ingest_credit,
    input logic                                ingest_pileup_valid,
    input pcd_in_item_t                        ingest_pileup_item,
    input logic                                ingest_ctrl_view_open,
    input logic                                ingest_ctrl_idle,
    input logic                                ingest_ctrl_event_view_in,
    input logic                                ingest_ctrl_event_view_dropped,
    input logic                                ingest_ctrl_event_crc_error,
    input logic                                ingest_ctrl_event_gap,
    input logic                                ingest_ctrl_event_short,
    input logic                                ingest_ctrl_event_long,
    input logic                                ingest_ctrl_event_unterminated,
    input logic                                ingest_ctrl_event_orphan,
    input logic                                ingest_ctrl_event_pixel_in,
    input logic         [        CREDIT_W-1:0] credits,
    input logic         [        CREDIT_W-1:0] credits_next,
    input logic                                closing_accept,
    input logic                                split_s1
);

  localparam int CREDITS_FULL = int'(PCD_STENCIL_FIFO_DEPTH);
  localparam int EXPECT_DEPTH = 8;
  localparam int EXPECT_INDEX_W = $clog2(EXPECT_DEPTH);
  localparam int LATENCY = int'(PCD_INGEST_LATENCY_MAX);
  localparam logic [PCD_STATUS_W-1:0] FRAMING_STATUS = PCD_STATUS_W'(
      (1 << PCD_VIEW_SHORT) | (1 << PCD_VIEW_LONG) | (1 << PCD_VIEW_UNTERMINATED)
      | (1 << PCD_VIEW_NO_CAL));
  localparam logic [PCD_STATUS_W-1:0] CHECK_STATUS = PCD_STATUS_W'(
      (1 << PCD_VIEW_CRC_ERROR) | (1 << PCD_VIEW_GAP));

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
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

  // Count cycles since reset, so that a look back never reaches into it
  int run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles <= 0;
    end else if (run_cycles < LATENCY) begin
      run_cycles <= run_cycles + 1;
    end
  end

  // Framing of the accepted beats, as the specification states it
  logic                                accept;
  logic                                accept_header;
  logic                                accept_pixel;
  logic                                accept_trailer;
  logic                                model_open;
  logic                                model_drop;
  logic                                model_set;
  logic                                model_no_cal;
  logic         [      PCD_GEOM_W-1:0] model_row_len;
  logic         [      PCD_GEOM_W-1:0] model_num_rows;
  logic         [PCD_RATE_SCALE_W-1:0] model_rate_scale;
  int                                  model_pixels;
  int                                  model_limit;
  int                                  model_dropped;
  logic                                model_orphan;
  logic                                model_extra;
  logic                                model_closing;

  // Expected items, in order
  pcd_in_item_t                        expected         [EXPECT_DEPTH];
  pcd_in_item_t                        expected_next    [           2];
  int                                  expected_count;
  int                                  owed_total;
  int                                  emitted_total;
  int                                  returned_total;
  int                                  outstanding;
  int                                  orphan_total;
  int                                  orphan_events;
  int                                  dropped_total;
  int                                  dropped_events;
  logic         [  EXPECT_INDEX_W-1:0] expected_head;
  pcd_in_item_t                        expected_item;
  logic                                item_header;
  logic                                item_pixel;
  logic                                item_trailer;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign accept_header = accept && s_axis_tuser;
  assign accept_pixel = accept && !s_axis_tuser && !s_axis_tlast;
  assign accept_trailer = accept && !s_axis_tuser && s_axis_tlast;
  assign model_orphan = (accept_pixel || accept_trailer) && !model_open;
  assign model_extra = accept_pixel && model_open && model_pixels >= model_limit;
  assign model_closing = accept_header && model_open;

  assign item_header = ingest_pileup_valid && ingest_pileup_item.view.kind == PCD_KIND_HEADER;
  assign item_pixel = ingest_pileup_valid && ingest_pileup_item.view.kind == PCD_KIND_PIXEL;
  assign item_trailer = ingest_pileup_valid && ingest_pileup_item.view.kind == PCD_KIND_TRAILER;

  // Describe the items this handshake makes
  always_comb begin
    pcd_in_item_t                        view_item;
    pcd_trailer_data_t                   trailer_data;
    logic              [PCD_COUNT_W-1:0] count;
    logic              [PCD_COUNT_W-1:0] above;

    count = '0;
    above = '0;
    expected_count = 0;
    expected_next[0] = '0;
    expected_next[1] = '0;

    view_item = '0;
    view_item.view.set = model_set;
    view_item.view.no_cal = model_no_cal;
    view_item.view.row_len = model_row_len;
    view_item.view.num_rows = model_num_rows;
    view_item.rate_scale = model_rate_scale;

    trailer_data = '0;
    trailer_data.pixels = model_pixels;
    trailer_data.dropped = model_dropped;

    if ((accept_trailer || accept_header) && model_open && !model_drop) begin
      expected_next[0] = view_item;
      expected_next[0].view.kind = PCD_KIND_TRAILER;
      expected_next[0].view.status[PCD_VIEW_SHORT] = model_pixels < model_limit;
      expected_next[0].view.status[PCD_VIEW_LONG] = model_dropped != 0;
      expected_next[0].view.status[PCD_VIEW_UNTERMINATED] = accept_header;
      expected_next[0].view.status[PCD_VIEW_NO_CAL] = model_no_cal;
      expected_next[0].data = trailer_data;
      expected_count = 1;
    end

    if (accept_header && ctrl_ingest_enable) begin
      expected_next[expected_count] = '0;
      expected_next[expected_count].view.kind = PCD_KIND_HEADER;
      expected_next[expected_count].view.set = table_ingest_set;
      expected_next[expected_count].view.no_cal = !table_ingest_set_valid;
      expected_next[expected_count].view.row_len = ctrl_ingest_row_len;
      expected_next[expected_count].view.num_rows = ctrl_ingest_num_rows;
      expected_next[expected_count].rate_scale = ctrl_ingest_rate_scale;
      expected_next[expected_count].data = s_axis_tdata;
      expected_count = expected_count + 1;
    end

    if (accept_pixel && model_open && !model_drop && model_pixels < model_limit) begin
      expected_next[0] = view_item;
      expected_next[0].view.kind = PCD_KIND_PIXEL;
      expected_next[0].view.row = PCD_GEOM_W'(model_pixels / int'(model_row_len));
      expected_next[0].view.column = PCD_GEOM_W'(model_pixels % int'(model_row_len));
      expected_next[0].view.index = PCD_GEOM_W'(model_pixels);
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        count = s_axis_tdata[b*PCD_COUNT_W+:PCD_COUNT_W];
        expected_next[0].saturated |= count == PCD_COUNT_MAX;
        if (b + 1 < PCD_THRESHOLDS) begin
          above = s_axis_tdata[(b+1)*PCD_COUNT_W+:PCD_COUNT_W];
          expected_next[0].order |= count < above;
        end
      end
      expected_next[0].data = s_axis_tdata;
      expected_count = 1;
    end
  end

  // Follow the view state of the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open <= 1'b0;
      model_drop <= 1'b0;
      model_set <= 1'b0;
      model_no_cal <= 1'b0;
      model_row_len <= '0;
      model_num_rows <= '0;
      model_rate_scale <= '0;
      model_pixels <= 0;
      model_limit <= 0;
      model_dropped <= 0;
    end else if (accept_header) begin
      model_open <= 1'b1;
      model_drop <= !ctrl_ingest_enable;
      model_set <= table_ingest_set;
      model_no_cal <= !table_ingest_set_valid;
      model_row_len <= ctrl_ingest_row_len;
      model_num_rows <= ctrl_ingest_num_rows;
      model_rate_scale <= ctrl_ingest_rate_scale;
      model_pixels <= 0;
      model_limit <= int'(ctrl_ingest_row_len) * int'(ctrl_ingest_num_rows);
      model_dropped <= 0;
    end else if (accept_trailer) begin
      model_open <= 1'b0;
    end else if (accept_pixel && model_open) begin
      if (model_pixels < model_limit) begin
        model_pixels <= model_pixels + 1;
      end else begin
        model_dropped <= model_dropped + 1;
      end
    end
  end

  // Queue the expected items and count them
  assign expected_head = EXPECT_INDEX_W'(emitted_total);
  assign expected_item = expected[expected_head];
  assign outstanding   = emitted_total - returned_total;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (slot < expected_count) begin
        expected[EXPECT_INDEX_W'(owed_total+slot)] <= expected_next[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_total <= 0;
      emitted_total <= 0;
      returned_total <= 0;
      orphan_total <= 0;
      orphan_events <= 0;
      dropped_total <= 0;
      dropped_events <= 0;
    end else begin
      owed_total <= owed_total + expected_count;
      emitted_total <= emitted_total + int'(ingest_pileup_valid);
      returned_total <= returned_total + int'(stencil_ingest_credit);
      orphan_total <= orphan_total + int'(model_orphan);
      orphan_events <= orphan_events + int'(ingest_ctrl_event_orphan);
      dropped_total <= dropped_total + int'(accept_header && !ctrl_ingest_enable);
      dropped_events <= dropped_events + int'(ingest_ctrl_event_view_dropped);
    end
  end

  // Input rules of the environment
  // These hold the testbench and the register block to their contracts, so a failure here is
  // a fault of the source.
  env_tvalid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(s_axis_tvalid));

  env_payload_known :
  assert property (@(posedge clk) disable iff (checks_off) s_axis_tvalid |-> !$isunknown(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  env_tvalid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  env_payload_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  env_credit_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(stencil_ingest_credit));

  env_settings_in_range :
  assert property (@(posedge clk) disable iff (checks_off) accept_header |-> !$isunknown(
      {ctrl_ingest_enable, table_ingest_set, table_ingest_set_valid,
                   ctrl_ingest_row_len, ctrl_ingest_num_rows, ctrl_ingest_rate_scale}
  ) && ctrl_ingest_row_len >= PCD_GEOM_W'(PCD_ROW_LEN_MIN) && ctrl_ingest_row_len <=
      PCD_GEOM_W'(MAX_ROW_LEN) && ctrl_ingest_num_rows >= PCD_GEOM_W'(PCD_NUM_ROWS_MIN) &&
      int'(ctrl_ingest_row_len) * int'(ctrl_ingest_num_rows) <= int'(MAX_PIXELS));

  env_credit_for_item :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_ingest_credit |-> outstanding > 0);

  // Control known out of reset
  control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        s_axis_tready,
        ingest_table_header,
        ingest_pileup_valid,
        ingest_ctrl_view_open,
        ingest_ctrl_idle,
        ingest_ctrl_event_view_in,
        ingest_ctrl_event_view_dropped,
        ingest_ctrl_event_crc_error,
        ingest_ctrl_event_gap,
        ingest_ctrl_event_short,
        ingest_ctrl_event_long,
        ingest_ctrl_event_unterminated,
        ingest_ctrl_event_orphan,
        ingest_ctrl_event_pixel_in
      }
  ));

  item_known :
  assert property (@(posedge clk) disable iff (checks_off) ingest_pileup_valid |-> !$isunknown(
      ingest_pileup_item
  ));

  // Ready low in reset and in the first cycle after it
  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_axis_tready);

  ready_low_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !s_axis_tready);

  no_item_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !ingest_pileup_valid);

  // Credit A stays within the stencil FIFO
  credits_not_negative :
  assert property (@(posedge clk) disable iff (checks_off)
      outstanding + int'(ingest_pileup_valid) <= CREDITS_FULL);

  credits_not_above_full :
  assert property (@(posedge clk) disable iff (checks_off) outstanding >= 0);

  credits_match_items :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(credits) == CREDITS_FULL - outstanding - int'(ingest_pileup_valid));

  ready_has_room :
  assert property (@(posedge clk) disable iff (checks_off) s_axis_tready |-> int'(credits) >= 2);

  // Ready drops after a closing header, and otherwise only for credits
  ready_low_after_closing :
  assert property (@(posedge clk) disable iff (checks_off) model_closing |=> !s_axis_tready);

  closing_seen :
  assert property (@(posedge clk) disable iff (checks_off) model_closing == closing_accept);

  ready_without_bubble :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) && !s_axis_tready |-> $past(
      closing_accept
  ) || int'($past(
      credits_next
  )) < 3);

  // Every item leaves within three cycles of its handshake, in order and as framed
  items_not_early :
  assert property (@(posedge clk) disable iff (checks_off)
      emitted_total + int'(ingest_pileup_valid) <= owed_total + expected_count);

  items_in_time :
  assert property (@(posedge clk) disable iff (checks_off)
      run_cycles >= LATENCY |-> emitted_total + int'(ingest_pileup_valid) >= $past(
      owed_total + expected_count, LATENCY
  ));

  item_matches :
  assert property (@(posedge clk) disable iff (checks_off) ingest_pileup_valid |->
      ingest_pileup_item.view.kind == expected_item.view.kind
      && ingest_pileup_item.view.set == expected_item.view.set
      && ingest_pileup_item.view.no_cal == expected_item.view.no_cal
      && ingest_pileup_item.view.row_len == expected_item.view.row_len
      && ingest_pileup_item.view.num_rows == expected_item.view.num_rows
      && ingest_pileup_item.rate_scale == expected_item.rate_scale
      && ingest_pileup_item.data == expected_item.data);

  pixel_matches :
  assert property (@(posedge clk) disable iff (checks_off) item_pixel |->
      ingest_pileup_item.view.row == expected_item.view.row
      && ingest_pileup_item.view.column == expected_item.view.column
      && ingest_pileup_item.view.index == expected_item.view.index
      && ingest_pileup_item.saturated == expected_item.saturated
      && ingest_pileup_item.order == expected_item.order);

  trailer_matches :
  assert property (@(posedge clk) disable iff (checks_off) item_trailer |->
      (ingest_pileup_item.view.status & FRAMING_STATUS) == expected_item.view.status);

  trailer_checks_only_received :
  assert property (@(posedge clk) disable iff (checks_off)
      item_trailer && ingest_pileup_item.view.status[PCD_VIEW_UNTERMINATED]
      |-> (ingest_pileup_item.view.status & CHECK_STATUS) == '0);

  status_only_on_trailers :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_pileup_valid && !item_trailer |-> ingest_pileup_item.view.status == '0);

  // Tag the table unit at every header handshake
  table_header_per_handshake :
  assert property (@(posedge clk) disable iff (checks_off) ingest_table_header == accept_header);

  // Events follow the items and the framing
  view_in_per_header :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_view_in == item_header);

  pixel_in_per_pixel :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_pixel_in == item_pixel);

  short_per_status :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_short
      == (item_trailer && ingest_pileup_item.view.status[PCD_VIEW_SHORT]));

  long_per_status :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_long
      == (item_trailer && ingest_pileup_item.view.status[PCD_VIEW_LONG]));

  unterminated_per_status :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_unterminated
      == (item_trailer && ingest_pileup_item.view.status[PCD_VIEW_UNTERMINATED]));

  crc_error_per_status :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_crc_error
      == (item_trailer && ingest_pileup_item.view.status[PCD_VIEW_CRC_ERROR]));

  gap_per_status :
  assert property (@(posedge clk) disable iff (checks_off) ingest_ctrl_event_gap
      == (item_trailer && ingest_pileup_item.view.status[PCD_VIEW_GAP]));

  orphans_not_early :
  assert property (@(posedge clk) disable iff (checks_off) orphan_events <= orphan_total);

  orphans_in_time :
  assert property (@(posedge clk) disable iff (checks_off)
      run_cycles >= LATENCY |-> orphan_events >= $past(
      orphan_total, LATENCY
  ));

  dropped_views_not_early :
  assert property (@(posedge clk) disable iff (checks_off) dropped_events <= dropped_total);

  dropped_views_in_time :
  assert property (@(posedge clk) disable iff (checks_off)
      run_cycles >= LATENCY |-> dropped_events >= $past(
      dropped_total, LATENCY
  ));

  // Status follows the input
  view_open_follows_input :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_ctrl_view_open == (model_open || $past(
      accept_trailer && model_open
  )));

  idle_when_nothing_owed :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_ctrl_idle |-> !model_open && emitted_total == owed_total);

  // Cover the closings, the drops and the credit limit
  cover_closing_header :
  cover property (@(posedge clk) disable iff (checks_off) model_closing && !model_drop);

  cover_closing_dropped_view :
  cover property (@(posedge clk) disable iff (checks_off) model_closing && model_drop);

  cover_orphan :
  cover property (@(posedge clk) disable iff (checks_off) model_orphan);

  cover_long_view :
  cover property (@(posedge clk) disable iff (checks_off) model_extra && !model_drop);

  cover_crc_error :
  cover property (@(posedge clk) disable iff (checks_off)
      item_trailer && ingest_pileup_item.view.status[PCD_VIEW_CRC_ERROR]);

  cover_gap :
  cover property (@(posedge clk) disable iff (checks_off)
      item_trailer && ingest_pileup_item.view.status[PCD_VIEW_GAP]);

  cover_short_unterminated :
  cover property (@(posedge clk) disable iff (checks_off)
      item_trailer && ingest_pileup_item.view.status[PCD_VIEW_UNTERMINATED]
      && ingest_pileup_item.view.status[PCD_VIEW_SHORT]);

  cover_ready_out_of_credits :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready && int'(credits) < 3);

  cover_credits_exhausted :
  cover property (@(posedge clk) disable iff (checks_off) credits == '0);

  cover_back_to_back_views :
  cover property (@(posedge clk) disable iff (checks_off) accept_trailer ##1 accept_header);

  cover_split_header_item :
  cover property (@(posedge clk) disable iff (checks_off) split_s1 ##1 item_trailer ##1 item_header);

  cover_settings_change_at_header :
  cover property (@(posedge clk) disable iff (checks_off)
      accept_header ##1 ctrl_ingest_row_len != $past(
      ctrl_ingest_row_len
  ));

endmodule
