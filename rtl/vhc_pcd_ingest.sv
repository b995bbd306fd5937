// Photon-counting input framing

module vhc_pcd_ingest
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned MAX_PIXELS  = 16384
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    input  logic         [        PCD_IN_W-1:0] s_axis_tdata,
    input  logic                                s_axis_tuser,
    input  logic                                s_axis_tlast,
    input  logic                                ctrl_ingest_enable,
    input  logic         [      PCD_GEOM_W-1:0] ctrl_ingest_row_len,
    input  logic         [      PCD_GEOM_W-1:0] ctrl_ingest_num_rows,
    input  logic         [PCD_RATE_SCALE_W-1:0] ctrl_ingest_rate_scale,
    input  logic                                table_ingest_set,
    input  logic                                table_ingest_set_valid,
    output logic                                ingest_table_header,
    input  logic                                stencil_ingest_credit,
    output logic                                ingest_pileup_valid,
    output pcd_in_item_t                        ingest_pileup_item,
    output logic                                ingest_ctrl_view_open,
    output logic                                ingest_ctrl_idle,
    output logic                                ingest_ctrl_event_view_in,
    output logic                                ingest_ctrl_event_view_dropped,
    output logic                                ingest_ctrl_event_crc_error,
    output logic                                ingest_ctrl_event_gap,
    output logic                                ingest_ctrl_event_short,
    output logic                                ingest_ctrl_event_long,
    output logic                                ingest_ctrl_event_unterminated,
    output logic                                ingest_ctrl_event_orphan,
    output logic                                ingest_ctrl_event_pixel_in
);

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam int unsigned COLUMN_W = $clog2(MAX_ROW_LEN);
  localparam int unsigned ROW_W = $clog2(MAX_PIXELS);
  localparam int unsigned INDEX_W = $clog2(MAX_PIXELS);
  localparam int unsigned PIXEL_COUNT_W = INDEX_W + 1;
  localparam int unsigned CREDIT_W = $clog2(PCD_STENCIL_FIFO_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(PCD_STENCIL_FIFO_DEPTH);

  // A beat accepted under ready can still make two items (a closing header)
  localparam logic [CREDIT_W-1:0] BEAT_ITEMS_MAX = CREDIT_W'(2);

  if (MAX_ROW_LEN < 8 || MAX_ROW_LEN > 2048 || MAX_ROW_LEN != 2 ** COLUMN_W) begin : g_row_len_check
    $error("vhc_pcd_ingest: MAX_ROW_LEN must be a power of two from 8 to 2048");
  end

  if (MAX_PIXELS < 2 * MAX_ROW_LEN || MAX_PIXELS > 65536 || MAX_PIXELS != 2 ** INDEX_W)
  begin : g_pixels_check
    $error("vhc_pcd_ingest: MAX_PIXELS must be a power of two from 2 MAX_ROW_LEN to 65536");
  end

  // Settings taken at a header
  typedef struct packed {
    logic                        enable;
    logic                        set;
    logic                        set_valid;
    logic [PCD_GEOM_W-1:0]       row_len;
    logic [PCD_GEOM_W-1:0]       num_rows;
    logic [PCD_RATE_SCALE_W-1:0] rate_scale;
  } header_settings_t;

  // Input register
  logic                                    accept;
  logic                                    accept_header;
  logic                                    beat_valid_s1;
  pcd_kind_e                               beat_kind_s1;
  logic             [        PCD_IN_W-1:0] beat_data_s1;
  header_settings_t                        header_settings;
  header_settings_t                        header_settings_s1;

  // Framing decode
  logic                                    header_s1;
  logic                                    pixel_s1;
  logic                                    trailer_s1;
  logic                                    open_s1;
  logic                                    split_s1;
  logic                                    close_s1;
  logic                                    orphan_s1;
  logic                                    pixel_in_s1;
  logic                                    extra_s1;
  logic                                    send_header_s1;
  logic                                    send_pixel_s1;
  logic                                    send_trailer_s1;
  logic                                    item_valid_s1;
  pcd_in_item_t                            item_s1;

  // View state
  logic                                    view_open;
  logic                                    view_drop;
  logic                                    view_set;
  logic                                    view_no_cal;
  logic             [      PCD_GEOM_W-1:0] view_row_len;
  logic             [      PCD_GEOM_W-1:0] view_num_rows;
  logic             [PCD_RATE_SCALE_W-1:0] view_rate_scale;
  logic             [        COLUMN_W-1:0] view_last_column;
  logic             [           ROW_W-1:0] view_last_row;
  logic             [        COLUMN_W-1:0] view_column;
  logic             [           ROW_W-1:0] view_row;
  logic             [   PIXEL_COUNT_W-1:0] view_pixels;
  logic                                    view_full;
  logic                                    view_long;
  logic             [      PCD_WORD_W-1:0] view_dropped;
  logic             [      PCD_WORD_W-1:0] view_number;
  logic                                    column_wrap_s1;

  // CRC and view-number checks
  logic             [           CRC_W-1:0] view_crc;
  logic             [           CRC_W-1:0] crc_base_s1;
  logic             [           CRC_W-1:0] crc_low_s1;
  logic             [           CRC_W-1:0] crc_next_s1;
  logic                                    crc_match_s1;
  logic                                    crc_good_s1;
  logic                                    good_view_seen;
  logic             [      PCD_WORD_W-1:0] expected_view;
  logic                                    gap_s1;

  // Counter checks
  pcd_counts_t                             counts_s1;
  logic                                    saturated_s1;
  logic                                    order_s1;

  // Credits and ready
  logic             [        CREDIT_W-1:0] credits;
  logic             [        CREDIT_W-1:0] credits_next;
  logic                                    view_open_after;
  logic                                    closing_accept;
  logic                                    item_pending;
  logic                                    ready_next;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign accept_header = accept && s_axis_tuser;

  // Take settings and table set in the handshake cycle
  assign header_settings = '{
          enable: ctrl_ingest_enable,
          set: table_ingest_set,
          set_valid: table_ingest_set_valid,
          row_len: ctrl_ingest_row_len,
          num_rows: ctrl_ingest_num_rows,
          rate_scale: ctrl_ingest_rate_scale
      };

  assign ingest_table_header = accept_header;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_settings_s1 <= '0;
    end else if (accept_header) begin
      header_settings_s1 <= header_settings;
    end
  end

  // Capture input beat
  // A header that closes a view stays in the input register for a second cycle, in which it
  // opens the next view. Ready is low in that cycle, so nothing overwrites it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= accept || split_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_kind_s1 <= PCD_KIND_PIXEL;
    end else if (accept) begin
      if (s_axis_tuser) begin
        beat_kind_s1 <= PCD_KIND_HEADER;
      end else if (s_axis_tlast) begin
        beat_kind_s1 <= PCD_KIND_TRAILER;
      end else begin
        beat_kind_s1 <= PCD_KIND_PIXEL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_data_s1 <= s_axis_tdata;
    end
  end

  // Decode beat against framing state
  assign header_s1 = beat_valid_s1 && beat_kind_s1 == PCD_KIND_HEADER;
  assign pixel_s1 = beat_valid_s1 && beat_kind_s1 == PCD_KIND_PIXEL;
  assign trailer_s1 = beat_valid_s1 && beat_kind_s1 == PCD_KIND_TRAILER;
  assign open_s1 = header_s1 && !view_open;
  assign split_s1 = header_s1 && view_open;
  assign close_s1 = trailer_s1 && view_open;
  assign orphan_s1 = (pixel_s1 || trailer_s1) && !view_open;
  assign pixel_in_s1 = pixel_s1 && view_open && !view_full;
  assign extra_s1 = pixel_s1 && view_open && view_full;

  assign send_header_s1 = open_s1 && header_settings_s1.enable;
  assign send_trailer_s1 = (split_s1 || close_s1) && !view_drop;
  assign send_pixel_s1 = pixel_in_s1 && !view_drop;
  assign item_valid_s1 = send_header_s1 || send_trailer_s1 || send_pixel_s1;

  // Accumulate CRC over the header and every pixel beat, low word first
  assign crc_base_s1 = open_s1 ? CRC_INIT : view_crc;

  vhc_crc32 u_crc_low (
      .crc_in   (crc_base_s1),
      .beat_data(beat_data_s1[CRC_W-1:0]),
      .crc_out  (crc_low_s1)
  );

  vhc_crc32 u_crc_high (
      .crc_in   (crc_low_s1),
      .beat_data(beat_data_s1[PCD_IN_W-1:CRC_W]),
      .crc_out  (crc_next_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_crc <= CRC_INIT;
    end else if (open_s1 || (pixel_s1 && view_open)) begin
      view_crc <= crc_next_s1;
    end
  end

  assign crc_match_s1 = beat_data_s1[CRC_W-1:0] == ~view_crc;

  // Check view number on views with a good CRC
  assign crc_good_s1 = close_s1 && !view_drop && crc_match_s1;
  assign gap_s1 = crc_good_s1 && good_view_seen && view_number != expected_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_view_seen <= 1'b0;
      expected_view  <= '0;
    end else if (crc_good_s1) begin
      good_view_seen <= 1'b1;
      expected_view  <= view_number + 1'b1;
    end
  end

  // Open and close views
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_open <= 1'b0;
    end else if (open_s1 || split_s1 || close_s1) begin
      view_open <= open_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_drop <= 1'b0;
      view_set <= 1'b0;
      view_no_cal <= 1'b0;
      view_row_len <= '0;
      view_num_rows <= '0;
      view_rate_scale <= '0;
      view_last_column <= '0;
      view_last_row <= '0;
      view_number <= '0;
    end else if (open_s1) begin
      view_drop <= !header_settings_s1.enable;
      view_set <= header_settings_s1.set;
      view_no_cal <= !header_settings_s1.set_valid;
      view_row_len <= header_settings_s1.row_len;
      view_num_rows <= header_settings_s1.num_rows;
      view_rate_scale <= header_settings_s1.rate_scale;
      view_last_column <= COLUMN_W'(header_settings_s1.row_len - 1'b1);
      view_last_row <= ROW_W'(header_settings_s1.num_rows - 1'b1);
      view_number <= beat_data_s1[PCD_WORD_W-1:0];
    end
  end

  // Count pixels, columns and rows
  // The view is full once the last column of the last row has arrived, so the limit
  // ROW_LEN x NUM_ROWS is found without a multiply.
  assign column_wrap_s1 = view_column == view_last_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_column <= '0;
      view_row <= '0;
      view_pixels <= '0;
      view_full <= 1'b0;
    end else if (open_s1) begin
      view_column <= '0;
      view_row <= '0;
      view_pixels <= '0;
      view_full <= 1'b0;
    end else if (pixel_in_s1) begin
      view_column <= column_wrap_s1 ? '0 : view_column + 1'b1;
      view_row <= column_wrap_s1 ? view_row + 1'b1 : view_row;
      view_pixels <= view_pixels + 1'b1;
      view_full <= column_wrap_s1 && view_row == view_last_row;
    end
  end

  // Count pixels past the limit, stopping at all ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_long <= 1'b0;
      view_dropped <= '0;
    end else if (open_s1) begin
      view_long <= 1'b0;
      view_dropped <= '0;
    end else if (extra_s1) begin
      view_long <= 1'b1;
      if (view_dropped != '1) begin
        view_dropped <= view_dropped + 1'b1;
      end
    end
  end

  // Check counter saturation and threshold order
  assign counts_s1 = pcd_counts_t'(beat_data_s1);

  always_comb begin
    saturated_s1 = 1'b0;
    order_s1 = 1'b0;
    for (int b = 0; b < PCD_THRESHOLDS; b++) begin
      saturated_s1 = saturated_s1 || counts_s1[b] == PCD_COUNT_MAX;
    end
    for (int b = 0; b < PCD_THRESHOLDS - 1; b++) begin
      order_s1 = order_s1 || counts_s1[b] < counts_s1[b+1];
    end
  end

  // Build the item
  always_comb begin
    pcd_trailer_data_t trailer_data;

    trailer_data = '0;
    trailer_data.dropped = view_dropped;
    trailer_data.pixels = PCD_WORD_W'(view_pixels);

    item_s1 = '0;
    item_s1.view.set = view_set;
    item_s1.view.no_cal = view_no_cal;
    item_s1.view.row_len = view_row_len;
    item_s1.view.num_rows = view_num_rows;
    item_s1.view.row = PCD_GEOM_W'(view_row);
    item_s1.view.column = PCD_GEOM_W'(view_column);
    item_s1.view.index = PCD_GEOM_W'(view_pixels[INDEX_W-1:0]);
    item_s1.rate_scale = view_rate_scale;
    if (send_trailer_s1) begin
      item_s1.view.kind = PCD_KIND_TRAILER;
      item_s1.view.status[PCD_VIEW_CRC_ERROR] = close_s1 && !crc_match_s1;
      item_s1.view.status[PCD_VIEW_GAP] = gap_s1;
      item_s1.view.status[PCD_VIEW_SHORT] = !view_full;
      item_s1.view.status[PCD_VIEW_LONG] = view_long;
      item_s1.view.status[PCD_VIEW_UNTERMINATED] = split_s1;
      item_s1.view.status[PCD_VIEW_NO_CAL] = view_no_cal;
      item_s1.data = trailer_data;
    end else if (send_pixel_s1) begin
      item_s1.view.kind = PCD_KIND_PIXEL;
      item_s1.saturated = saturated_s1;
      item_s1.order = order_s1;
      item_s1.data = beat_data_s1;
    end else begin
      item_s1.view.kind = PCD_KIND_HEADER;
      item_s1.view.set = header_settings_s1.set;
      item_s1.view.no_cal = !header_settings_s1.set_valid;
      item_s1.view.row_len = header_settings_s1.row_len;
      item_s1.view.num_rows = header_settings_s1.num_rows;
      item_s1.view.row = '0;
      item_s1.view.column = '0;
      item_s1.view.index = '0;
      item_s1.rate_scale = header_settings_s1.rate_scale;
      item_s1.data = beat_data_s1;
    end
  end

  // Register the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_pileup_valid <= 1'b0;
    end else begin
      ingest_pileup_valid <= item_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s1) begin
      ingest_pileup_item <= item_s1;
    end
  end

  // Track free entries of the stencil input FIFO
  // An item takes its credit in the cycle it is built, one cycle before it leaves.
  assign credits_next = credits - CREDIT_W'(item_valid_s1) + CREDIT_W'(stencil_ingest_credit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= CREDITS_FULL;
    end else if (item_valid_s1 != stencil_ingest_credit) begin
      credits <= credits_next;
    end
  end

  // Drive ready from a flop
  // Ready for the next cycle keeps room for one item not yet built (a beat accepted now, or
  // the header of a closing header) and two for the next beat. A header that closes a view
  // drops ready for one cycle, in which the closing trailer goes ahead of it.
  assign view_open_after = beat_valid_s1 ? header_s1 || (view_open && !trailer_s1) : view_open;
  assign closing_accept = accept_header && view_open_after;
  assign item_pending = accept || split_s1;
  assign ready_next = !closing_accept && credits_next >= BEAT_ITEMS_MAX + CREDIT_W'(item_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= ready_next;
    end
  end

  // Report status
  assign ingest_ctrl_view_open = view_open || header_s1;
  assign ingest_ctrl_idle = !view_open && !beat_valid_s1 && !ingest_pileup_valid;

  // Raise framing events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_ctrl_event_view_in <= 1'b0;
      ingest_ctrl_event_view_dropped <= 1'b0;
      ingest_ctrl_event_crc_error <= 1'b0;
      ingest_ctrl_event_gap <= 1'b0;
      ingest_ctrl_event_short <= 1'b0;
      ingest_ctrl_event_long <= 1'b0;
      ingest_ctrl_event_unterminated <= 1'b0;
      ingest_ctrl_event_orphan <= 1'b0;
      ingest_ctrl_event_pixel_in <= 1'b0;
    end else begin
      ingest_ctrl_event_view_in <= send_header_s1;
      ingest_ctrl_event_view_dropped <= open_s1 && !header_settings_s1.enable;
      ingest_ctrl_event_crc_error <= close_s1 && !view_drop && !crc_match_s1;
      ingest_ctrl_event_gap <= gap_s1;
      ingest_ctrl_event_short <= send_trailer_s1 && !view_full;
      ingest_ctrl_event_long <= send_trailer_s1 && view_long;
      ingest_ctrl_event_unterminated <= split_s1 && !view_drop;
      ingest_ctrl_event_orphan <= orphan_s1;
      ingest_ctrl_event_pixel_in <= send_pixel_s1;
    end
  end

endmodule
