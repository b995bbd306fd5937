// Compressor framing checker

module vhc_pc_frame_chk
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_axis_tvalid,
    input logic                                    s_axis_tready,
    input logic           [           PC_IN_W-1:0] s_axis_tdata,
    input logic                                    s_axis_tuser,
    input logic                                    s_axis_tlast,
    input logic                                    ctrl_frame_enable,
    input logic                                    ctrl_frame_force_raw,
    input logic           [      PC_ROW_LEN_W-1:0] ctrl_frame_row_len,
    input logic           [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    input logic                                    frame_predict_valid,
    input pc_frame_item_t                          frame_predict_item,
    input logic                                    frame_ctrl_view_open,
    input logic                                    frame_ctrl_dropping,
    input logic                                    frame_ctrl_idle,
    input logic                                    frame_ctrl_event_view_in,
    input logic                                    frame_ctrl_event_view_dropped,
    input logic                                    frame_ctrl_event_no_trailer,
    input logic                                    frame_ctrl_event_long,
    input logic                                    frame_ctrl_event_orphan,
    input logic                                    frame_ctrl_event_sample_in,
    input logic           [       PC_CREDIT_W-1:0] credits,
    input logic                                    pending_header,
    input logic                                    close_by_header,
    input logic                                    close_by_limit
);

  logic                        accept;
  logic                        item_header;
  logic                        item_sample;
  logic                        item_trailer;
  int                          returned_credits;
  int                          shadow_credits;
  int                          item_reserve;
  logic                        item_view_open;
  logic [PC_COUNT_FIELD_W-1:0] item_count;
  logic [    PC_ROW_LEN_W-1:0] item_row_len;
  logic [    PC_ROW_LEN_W-1:0] item_column;
  logic                        item_first_row;
  logic                        input_view_open;
  logic                        input_view_dropped;
  logic [PC_COUNT_FIELD_W-1:0] input_view_count;
  logic                        header_awaited;
  logic [         PC_IN_W-1:0] awaited_word;
  logic [    PC_ROW_LEN_W-1:0] awaited_row_len;
  logic                        awaited_force_raw;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic                        reset_armed;
  logic                        reset_seen;
  logic                        checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign item_header = frame_predict_valid && frame_predict_item.kind == PC_KIND_HEADER;
  assign item_sample = frame_predict_valid && frame_predict_item.kind == PC_KIND_SAMPLE;
  assign item_trailer = frame_predict_valid && frame_predict_item.kind == PC_KIND_TRAILER;

  // Count credits from the items and the returns
  // An item takes its credits in the cycle it is registered, so the count of a cycle already
  // includes the item that is valid in it.
  assign item_reserve = item_trailer ? int'(PC_RESERVE_TRAILER)
      : frame_predict_valid ? int'(PC_RESERVE_BEAT) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_credits <= int'(PC_CREDITS);
    end else begin
      returned_credits <= shadow_credits + int'(egress_frame_credit_return);
    end
  end

  assign shadow_credits = returned_credits - item_reserve;

  // Follow the items of each view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_view_open <= 1'b0;
      item_count <= '0;
      item_row_len <= '0;
      item_column <= '0;
      item_first_row <= 1'b1;
    end else if (item_header) begin
      item_view_open <= 1'b1;
      item_count <= '0;
      item_row_len <= frame_predict_item.row_len;
      item_column <= '0;
      item_first_row <= 1'b1;
    end else if (item_trailer) begin
      item_view_open <= 1'b0;
    end else if (item_sample) begin
      item_count <= item_count + 1'b1;
      if (item_column + 1'b1 == item_row_len) begin
        item_column <= '0;
        item_first_row <= 1'b0;
      end else begin
        item_column <= item_column + 1'b1;
      end
    end
  end

  // Frame the accepted beats as the specification does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_view_open <= 1'b0;
      input_view_dropped <= 1'b0;
      input_view_count <= '0;
    end else if (accept && s_axis_tuser) begin
      input_view_open <= 1'b1;
      input_view_dropped <= !ctrl_frame_enable;
      input_view_count <= '0;
    end else if (accept && input_view_open) begin
      if (s_axis_tlast || input_view_count == PC_COUNT_FIELD_W'(PC_VIEW_SAMPLES_MAX)) begin
        input_view_open <= 1'b0;
      end else begin
        input_view_count <= input_view_count + 1'b1;
      end
    end
  end

  // Hold the settings of each compressed header until its item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_awaited <= 1'b0;
    end else if (accept && s_axis_tuser) begin
      header_awaited <= ctrl_frame_enable;
    end else if (item_header) begin
      header_awaited <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && s_axis_tuser) begin
      awaited_word <= s_axis_tdata;
      awaited_row_len <= ctrl_frame_row_len;
      awaited_force_raw <= ctrl_frame_force_raw;
    end
  end

  // Input rules of the environment
  // These hold the testbench to AXI4-Stream, so a failure here is a fault of the source.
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

  // Control known out of reset
  tready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(s_axis_tready));

  valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(frame_predict_valid));

  item_known :
  assert property (@(posedge clk) disable iff (checks_off) frame_predict_valid |-> !$isunknown(
      frame_predict_item
  ));

  status_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {frame_ctrl_view_open, frame_ctrl_dropping, frame_ctrl_idle}
  ));

  events_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        frame_ctrl_event_view_in,
        frame_ctrl_event_view_dropped,
        frame_ctrl_event_no_trailer,
        frame_ctrl_event_long,
        frame_ctrl_event_orphan,
        frame_ctrl_event_sample_in
      }
  ));

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !s_axis_tready);

  // Credits stay in range and match the items sent
  credits_match :
  assert property (@(posedge clk) disable iff (checks_off) shadow_credits == int'(credits));

  credits_not_negative :
  assert property (@(posedge clk) disable iff (checks_off) shadow_credits >= 0);

  credits_not_above_total :
  assert property (@(posedge clk) disable iff (checks_off) shadow_credits <= int'(PC_CREDITS));

  // Ready covers the largest reservation, and drops only for a reason
  ready_has_room :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tready |-> credits >= PC_CREDIT_W'(PC_RESERVE_MAX));

  ready_without_bubble :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) && !s_axis_tready && credits >= PC_CREDIT_W'(PC_RESERVE_MAX) |-> pending_header || $past(
      close_by_header || close_by_limit
  ));

  ready_low_after_closing :
  assert property (@(posedge clk) disable iff (checks_off)
      close_by_header || close_by_limit |=> !s_axis_tready);

  ready_low_while_pending :
  assert property (@(posedge clk) disable iff (checks_off) pending_header |-> !s_axis_tready);

  pending_needs_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      pending_header && credits >= PC_CREDIT_W'(PC_RESERVE_BEAT) |=> !pending_header);

  // Items obey the framing
  header_outside_view :
  assert property (@(posedge clk) disable iff (checks_off) item_header |-> !item_view_open);

  sample_inside_view :
  assert property (@(posedge clk) disable iff (checks_off) item_sample |-> item_view_open);

  trailer_inside_view :
  assert property (@(posedge clk) disable iff (checks_off) item_trailer |-> item_view_open);

  trailer_counts_samples :
  assert property (@(posedge clk) disable iff (checks_off)
      item_trailer |-> frame_predict_item.close.count == item_count);

  overlong_at_limit :
  assert property (@(posedge clk) disable iff (checks_off)
      item_trailer && frame_predict_item.close.overlong
      |-> frame_predict_item.close.unterminated
      && frame_predict_item.close.count == PC_COUNT_FIELD_W'(PC_VIEW_SAMPLES_MAX));

  unterminated_word_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      item_trailer && frame_predict_item.close.unterminated |-> frame_predict_item.word == '0);

  sample_position :
  assert property (@(posedge clk) disable iff (checks_off)
      item_sample |-> frame_predict_item.column == item_column
      && frame_predict_item.first_row == item_first_row
      && frame_predict_item.block_pos == item_count[PC_BLOCK_POS_W-1:0]);

  row_len_above_minimum :
  assert property (@(posedge clk) disable iff (checks_off)
      item_header |-> frame_predict_item.row_len >= PC_ROW_LEN_W'(PC_ROW_LEN_MIN));

  if (MAX_ROW_LEN < 2 ** PC_ROW_LEN_W - 1) begin : g_row_len_limit
    row_len_within_buffer :
    assert property (@(posedge clk) disable iff (checks_off)
        item_header |-> frame_predict_item.row_len <= PC_ROW_LEN_W'(MAX_ROW_LEN));
  end

  // Beats become items one cycle after their handshake
  sample_forwarded :
  assert property (@(posedge clk) disable iff (checks_off)
      accept && !s_axis_tuser && !s_axis_tlast && frame_ctrl_view_open && !frame_ctrl_dropping
      && !close_by_limit |=> item_sample && frame_predict_item.word == $past(
      s_axis_tdata
  ));

  trailer_forwarded :
  assert property (@(posedge clk) disable iff (checks_off)
      accept && !s_axis_tuser && s_axis_tlast && frame_ctrl_view_open && !frame_ctrl_dropping
      |=> item_trailer && frame_predict_item.word == $past(
      s_axis_tdata
  ) && !frame_predict_item.close.unterminated);

  header_forwarded :
  assert property (@(posedge clk) disable iff (checks_off)
      accept && s_axis_tuser && !frame_ctrl_view_open && ctrl_frame_enable
      |=> item_header && frame_predict_item.word == $past(
      s_axis_tdata
  ) && frame_predict_item.row_len == $past(
      ctrl_frame_row_len
  ));

  // A header becomes its own item with the settings of its handshake, or none when dropped
  header_item_awaited :
  assert property (@(posedge clk) disable iff (checks_off) item_header |-> header_awaited);

  header_item_settings :
  assert property (@(posedge clk) disable iff (checks_off)
      item_header |-> frame_predict_item.word == awaited_word
      && frame_predict_item.row_len == awaited_row_len
      && frame_predict_item.force_raw == awaited_force_raw);

  header_item_before_next_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      header_awaited && accept |-> item_header);

  closing_header_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
      close_by_header && !frame_ctrl_dropping |=> item_trailer
      && frame_predict_item.close.unterminated && !frame_predict_item.close.overlong);

  dropped_view_silent :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_ctrl_dropping && accept && !s_axis_tuser |=> !frame_predict_valid);

  orphan_silent :
  assert property (@(posedge clk) disable iff (checks_off)
      accept && !s_axis_tuser && !frame_ctrl_view_open |=> !frame_predict_valid);

  // Status follows the framing of the input
  view_open_follows_input :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_view_open == input_view_open);

  dropping_follows_input :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_ctrl_dropping == (input_view_open && input_view_dropped));

  // Events follow handshakes
  view_in_per_header :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_view_in == $past(
      accept && s_axis_tuser
  ));

  no_trailer_per_closing :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_no_trailer == $past(
      accept && s_axis_tuser && frame_ctrl_view_open
  ));

  orphan_per_beat :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_orphan == $past(
      accept && !s_axis_tuser && (!frame_ctrl_view_open || close_by_limit)
  ));

  long_per_limit :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_long == $past(
      close_by_limit
  ));

  sample_in_per_item :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_ctrl_event_sample_in == item_sample);

  dropped_needs_view_in :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_ctrl_event_view_dropped |-> frame_ctrl_event_view_in);

  // Cover the closings, the waits and the tight row buffer case
  cover_closing_header :
  cover property (@(posedge clk) disable iff (checks_off) close_by_header && !frame_ctrl_dropping);

  cover_closing_dropped :
  cover property (@(posedge clk) disable iff (checks_off) close_by_header && frame_ctrl_dropping);

  cover_closing_limit :
  cover property (@(posedge clk) disable iff (checks_off) close_by_limit);

  cover_orphan :
  cover property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_orphan);

  cover_view_dropped :
  cover property (@(posedge clk) disable iff (checks_off) frame_ctrl_event_view_dropped);

  cover_ready_out_of_room :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready && credits < PC_CREDIT_W'(PC_RESERVE_MAX));

  cover_pending_waits :
  cover property (@(posedge clk) disable iff (checks_off) pending_header && $past(pending_header));

  cover_row_wrap_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) item_sample && $past(
      item_sample
  ) && frame_predict_item.column == '0 && item_row_len == PC_ROW_LEN_W'(PC_ROW_LEN_MIN));

  cover_empty_view :
  cover property (@(posedge clk) disable iff (checks_off)
      item_trailer && frame_predict_item.close.count == '0);

  cover_header_waits_for_room :
  cover property (@(posedge clk) disable iff (checks_off)
      header_awaited && pending_header && credits == '0);

  cover_pending_header_keeps_old_settings :
  cover property (@(posedge clk) disable iff (checks_off) item_header && $past(
      pending_header
  ) && (frame_predict_item.row_len != ctrl_frame_row_len ||
        frame_predict_item.force_raw != ctrl_frame_force_raw));

  cover_credits_exhausted :
  cover property (@(posedge clk) disable iff (checks_off) credits == '0);

endmodule
