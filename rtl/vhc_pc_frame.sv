// Compressor view framing

module vhc_pc_frame
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    s_axis_tvalid,
    output logic                                    s_axis_tready,
    input  logic           [           PC_IN_W-1:0] s_axis_tdata,
    input  logic                                    s_axis_tuser,
    input  logic                                    s_axis_tlast,
    input  logic                                    ctrl_frame_enable,
    input  logic                                    ctrl_frame_force_raw,
    input  logic           [      PC_ROW_LEN_W-1:0] ctrl_frame_row_len,
    input  logic           [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    output logic                                    frame_predict_valid,
    output pc_frame_item_t                          frame_predict_item,
    output logic                                    frame_ctrl_view_open,
    output logic                                    frame_ctrl_dropping,
    output logic                                    frame_ctrl_idle,
    output logic                                    frame_ctrl_event_view_in,
    output logic                                    frame_ctrl_event_view_dropped,
    output logic                                    frame_ctrl_event_no_trailer,
    output logic                                    frame_ctrl_event_long,
    output logic                                    frame_ctrl_event_orphan,
    output logic                                    frame_ctrl_event_sample_in
);

  localparam int unsigned RESERVE_W = PC_WORD_COUNT_W;
  localparam logic [PC_COUNT_FIELD_W-1:0] COUNT_LIMIT = PC_COUNT_FIELD_W'(PC_VIEW_SAMPLES_MAX);

  if (MAX_ROW_LEN < PC_ROW_LEN_MIN || MAX_ROW_LEN >= 2 ** PC_ROW_LEN_W) begin : g_row_len_check
    $error("vhc_pc_frame: MAX_ROW_LEN must lie in 2 to 4095");
  end

  // Input decode
  logic                                  accept;
  logic                                  beat_header;
  logic                                  beat_trailer;
  logic                                  beat_sample;
  logic                                  view_full;
  logic                                  open_view;
  logic                                  close_by_header;
  logic                                  close_by_trailer;
  logic                                  close_by_limit;
  logic                                  sample_in_view;
  logic                                  orphan_beat;

  // View state
  logic                                  view_open;
  logic                                  view_drop;
  logic                                  view_force_raw;
  logic           [    PC_ROW_LEN_W-1:0] view_row_len;
  logic           [    PC_ROW_LEN_W-1:0] view_last_column;
  logic           [PC_COUNT_FIELD_W-1:0] view_count;
  logic           [    PC_ROW_LEN_W-1:0] view_column;
  logic                                  view_first_row;
  logic                                  column_wrap;

  // Header held behind a closing item
  logic                                  pending_header;
  logic           [         PC_IN_W-1:0] pending_word;
  logic                                  pending_send;
  logic                                  pending_next;

  // Item and reservation
  logic                                  send_trailer;
  logic                                  send_sample;
  logic                                  send_header;
  logic                                  item_valid;
  pc_frame_item_t                        item;
  logic           [       RESERVE_W-1:0] item_reserve;
  logic           [     PC_CREDIT_W-1:0] credits;
  logic           [     PC_CREDIT_W-1:0] credits_next;

  assign accept = s_axis_tvalid && s_axis_tready;

  // Classify the accepted beat
  assign beat_header = s_axis_tuser;
  assign beat_trailer = !s_axis_tuser && s_axis_tlast;
  assign beat_sample = !s_axis_tuser && !s_axis_tlast;
  assign view_full = view_count == COUNT_LIMIT;

  assign open_view = accept && beat_header;
  assign close_by_header = open_view && view_open;
  assign close_by_trailer = accept && beat_trailer && view_open;
  assign close_by_limit = accept && beat_sample && view_open && view_full;
  assign sample_in_view = accept && beat_sample && view_open && !view_full;
  assign orphan_beat = accept && !beat_header && (!view_open || close_by_limit);

  // Open and close views
  // The view settings are taken in the handshake cycle, so a register write that completes
  // in the same cycle is not seen by this header.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_open <= 1'b0;
    end else if (open_view || close_by_trailer || close_by_limit) begin
      view_open <= open_view;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_drop <= 1'b0;
      view_force_raw <= 1'b0;
      view_row_len <= PC_ROW_LEN_W'(PC_ROW_LEN_RESET);
      view_last_column <= PC_ROW_LEN_W'(PC_ROW_LEN_RESET - 1);
    end else if (open_view) begin
      view_drop <= !ctrl_frame_enable;
      view_force_raw <= ctrl_frame_force_raw;
      view_row_len <= ctrl_frame_row_len;
      view_last_column <= ctrl_frame_row_len - 1'b1;
    end
  end

  // Count samples, columns and the first row
  assign column_wrap = view_column == view_last_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_count <= '0;
      view_column <= '0;
      view_first_row <= 1'b1;
    end else if (open_view) begin
      view_count <= '0;
      view_column <= '0;
      view_first_row <= 1'b1;
    end else if (sample_in_view) begin
      view_count <= view_count + 1'b1;
      view_column <= column_wrap ? '0 : view_column + 1'b1;
      view_first_row <= view_first_row && !column_wrap;
    end
  end

  // Hold a header behind the closing item of a compressed view
  // The header item waits for one credit of its own, and input ready stays low meanwhile. A
  // header that closes a dropped view sends its item at once, since nothing goes ahead of it.
  assign pending_send = pending_header && (view_drop || credits >= PC_CREDIT_W'(PC_RESERVE_BEAT));
  assign pending_next = (close_by_header && !view_drop) || (pending_header && !pending_send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_header <= 1'b0;
    end else begin
      pending_header <= pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_by_header) begin
      pending_word <= s_axis_tdata;
    end
  end

  // Choose the item of this cycle
  assign send_trailer = (close_by_header || close_by_trailer || close_by_limit) && !view_drop;
  assign send_sample = sample_in_view && !view_drop;
  assign send_header = (pending_send && !view_drop)
      || (open_view && (!view_open || view_drop) && ctrl_frame_enable);
  assign item_valid = send_trailer || send_sample || send_header;

  always_comb begin
    item = '0;
    item.row_len = view_row_len;
    item.force_raw = view_force_raw;
    if (send_trailer) begin
      item.kind = PC_KIND_TRAILER;
      item.word = close_by_trailer ? s_axis_tdata : '0;
      item.close.unterminated = !close_by_trailer;
      item.close.overlong = close_by_limit;
      item.close.count = view_count;
    end else if (send_sample) begin
      item.kind = PC_KIND_SAMPLE;
      item.word = s_axis_tdata;
      item.column = view_column;
      item.first_row = view_first_row;
      item.block_pos = view_count[PC_BLOCK_POS_W-1:0];
    end else if (pending_header) begin
      item.kind = PC_KIND_HEADER;
      item.word = pending_word;
    end else begin
      item.kind = PC_KIND_HEADER;
      item.word = s_axis_tdata;
      item.row_len = ctrl_frame_row_len;
      item.force_raw = ctrl_frame_force_raw;
    end
  end

  always_comb begin
    item_reserve = '0;
    if (send_trailer) begin
      item_reserve = RESERVE_W'(PC_RESERVE_TRAILER);
    end else if (item_valid) begin
      item_reserve = RESERVE_W'(PC_RESERVE_BEAT);
    end
  end

  // Register the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_predict_valid <= 1'b0;
    end else begin
      frame_predict_valid <= item_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid) begin
      frame_predict_item <= item;
    end
  end

  // Track output room
  assign credits_next = credits - PC_CREDIT_W'(item_reserve)
      + PC_CREDIT_W'(egress_frame_credit_return);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= PC_CREDIT_W'(PC_CREDITS);
    end else begin
      credits <= credits_next;
    end
  end

  // Drive ready from a flop
  // Ready drops for at least the cycle after a closing, because the closing item takes the
  // room that the ready rule kept for this beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= credits_next >= PC_CREDIT_W'(PC_RESERVE_MAX) && !pending_next
          && !close_by_header && !close_by_limit;
    end
  end

  // Report status
  assign frame_ctrl_view_open = view_open;
  assign frame_ctrl_dropping = view_open && view_drop;
  assign frame_ctrl_idle = credits == PC_CREDIT_W'(PC_CREDITS) && !pending_header;

  // Raise framing events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctrl_event_view_in <= 1'b0;
      frame_ctrl_event_view_dropped <= 1'b0;
      frame_ctrl_event_no_trailer <= 1'b0;
      frame_ctrl_event_long <= 1'b0;
      frame_ctrl_event_orphan <= 1'b0;
      frame_ctrl_event_sample_in <= 1'b0;
    end else begin
      frame_ctrl_event_view_in <= open_view;
      frame_ctrl_event_view_dropped <= open_view && !ctrl_frame_enable;
      frame_ctrl_event_no_trailer <= close_by_header;
      frame_ctrl_event_long <= close_by_limit;
      frame_ctrl_event_orphan <= orphan_beat;
      frame_ctrl_event_sample_in <= send_sample;
    end
  end

endmodule
