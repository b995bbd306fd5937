// Input framing and checks

module vhc_ingest
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic    [AXIS_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tuser,
    input  logic                 s_axis_tlast,
    // Only ENABLE, SAT_LEVEL and STUCK_VIEWS are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                 ctrl_ingest_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 ingest_correct_valid,
    output beat_t                ingest_correct_beat,
    input  logic                 correct_ingest_ready,
    output events_t              ingest_ctrl_events,
    output logic    [VIEW_W-1:0] ingest_ctrl_missing,
    output logic                 ingest_ctrl_view_open,
    output logic                 ingest_ctrl_empty
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned HALF_CHAN = NUM_CHAN / 2;
  localparam int unsigned HALF_INDEX_W = $clog2(HALF_CHAN);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BEAT_W = $bits(beat_t);
  localparam int unsigned CRC_W = 32;
  localparam int unsigned HIST_CODE_W = 11;
  localparam int unsigned FIFO_COUNT_W = $clog2(INGEST_FIFO_DEPTH) + 1;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  // Ready is decided from the FIFO count in the cycle before a beat is accepted, and the beat is
  // pushed five cycles after acceptance (six for a header that closes a view). Up to seven earlier
  // pushes can land in that window, so ready needs room for eight.
  localparam int unsigned IN_FLIGHT_MAX = 8;
  localparam int unsigned READY_LIMIT = INGEST_FIFO_DEPTH - IN_FLIGHT_MAX;

  // Input register
  logic                           accept;
  logic                           in_valid_s0;
  logic        [      AXIS_W-1:0] in_data_s0;
  logic                           in_user_s0;
  logic                           in_last_s0;
  logic                           view_open_after_s0;
  logic                           ready_room;

  // Framing state
  logic                           view_open;
  logic                           view_drop;
  logic                           view_full;
  logic                           view_long;
  logic                           view_kv_seq;
  logic                           view_bank;
  logic                           view_upper;
  logic        [      VIEW_W-1:0] view_number;
  logic        [     COUNT_W-1:0] view_count;
  logic        [HALF_INDEX_W-1:0] view_half_index;
  logic        [       CRC_W-1:0] view_crc;
  logic                           kv_known;
  logic                           kv_last;

  // Framing decode
  logic        [      VIEW_W-1:0] hdr_view_s0;
  logic                           hdr_kv_s0;
  logic        [      CODE_W-1:0] smp_code_s0;
  logic        [     SLICE_W-1:0] smp_tag_s0;
  logic                           header_s0;
  logic                           trailer_s0;
  logic                           sample_s0;
  logic                           open_s0;
  logic                           split_s0;
  logic                           close_s0;
  logic                           orphan_s0;
  logic                           forward_s0;
  logic                           extra_s0;
  logic                           kv_seq_s0;
  logic                           crc_match_s0;
  logic                           last_chan_s0;
  logic                           last_lower_s0;
  logic        [     SLICE_W-1:0] slice_s0;
  logic        [       CRC_W-1:0] crc_base_s0;
  logic        [       CRC_W-1:0] crc_next_s0;
  logic                           beat_valid_s0;
  logic                           push_s0;
  beat_t                          beat_s0;
  events_t                        events_s0;

  // Stage s1: gap check, saturation check, history lookup
  logic                           beat_valid_s1;
  logic                           push_s1;
  logic                           sample_s1;
  beat_t                          beat_s1;
  events_t                        events_s1;
  logic                           received_s1;
  logic                           crc_good_s1;
  logic                           advance_s1;
  logic        [      VIEW_W-1:0] view_s1;
  logic                           bank_s1;
  logic                           upper_s1;
  logic        [HALF_INDEX_W-1:0] half_index_s1;
  logic                           last_chan_s1;
  logic                           expected_known;
  logic        [      VIEW_W-1:0] expected_view;
  logic                           gap_s1;
  logic        [      VIEW_W-1:0] missing_s1;
  logic        [      CODE_W-1:0] smp_code_s1;
  trl_status_t                    status_s1;
  beat_t                          beat_next_s1;

  // Stages s2 to s4: stuck check and push
  logic                           beat_valid_s2;
  logic                           push_s2;
  logic                           sample_s2;
  beat_t                          beat_s2;
  events_t                        events_s2;
  logic        [      VIEW_W-1:0] missing_s2;
  logic                           beat_valid_s3;
  logic                           push_s3;
  logic                           sample_s3;
  beat_t                          beat_s3;
  logic                           stuck_s3;
  logic                           push_s4;
  beat_t                          beat_s4;
  events_t                        events_s4;

  // Input FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker, which proves that ready leaves room for every push
  logic                           fifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [FIFO_COUNT_W-1:0] fifo_count;

  assign accept = s_axis_tvalid && s_axis_tready;

  // Capture input beat
  // A header that closes a view stays in the input register for a second cycle while the
  // generated trailer goes ahead of it. Ready is low in that cycle, so nothing is overwritten.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0 <= 1'b0;
    end else begin
      in_valid_s0 <= accept || split_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_user_s0 <= 1'b0;
      in_last_s0 <= 1'b0;
    end else if (accept) begin
      in_user_s0 <= s_axis_tuser;
      in_last_s0 <= s_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data_s0 <= s_axis_tdata;
    end
  end

  // Drive ready from a flop
  // A header accepted while a view will still be open needs two FIFO slots and two cycles of the
  // framing stage, so ready drops for the following cycle.
  assign view_open_after_s0 = in_valid_s0 ? (in_user_s0 || (view_open && !in_last_s0)) : view_open;
  assign ready_room = fifo_count <= FIFO_COUNT_W'(READY_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= ready_room && !(accept && s_axis_tuser && view_open_after_s0);
    end
  end

  // Decode beat against framing state
  assign hdr_view_s0 = in_data_s0[VIEW_W-1:0];
  assign hdr_kv_s0 = in_data_s0[VIEW_W];
  assign smp_code_s0 = in_data_s0[CODE_W-1:0];
  assign smp_tag_s0 = in_data_s0[CODE_W+:SLICE_W];
  assign header_s0 = in_valid_s0 && in_user_s0;
  assign trailer_s0 = in_valid_s0 && !in_user_s0 && in_last_s0;
  assign sample_s0 = in_valid_s0 && !in_user_s0 && !in_last_s0;
  assign open_s0 = header_s0 && !view_open;
  assign split_s0 = header_s0 && view_open;
  assign close_s0 = trailer_s0 && view_open;
  assign orphan_s0 = (trailer_s0 || sample_s0) && !view_open;
  assign forward_s0 = sample_s0 && view_open && !view_full;
  assign extra_s0 = sample_s0 && view_open && view_full;
  assign kv_seq_s0 = (NUM_SETS > 1) && kv_known && (kv_last == hdr_kv_s0);
  assign last_chan_s0 = view_count == COUNT_W'(NUM_CHAN - 1);
  assign last_lower_s0 = view_half_index == HALF_INDEX_W'(HALF_CHAN - 1);
  assign slice_s0 = view_number[SLICE_W-1:0] + view_count[SLICE_W-1:0];

  // Accumulate CRC over header and every sample beat
  assign crc_base_s0 = open_s0 ? CRC_INIT : view_crc;
  assign crc_match_s0 = in_data_s0 == ~view_crc;

  vhc_crc32 u_crc (
      .crc_in   (crc_base_s0),
      .beat_data(in_data_s0),
      .crc_out  (crc_next_s0)
  );

  always_ff @(posedge clk) begin
    if (open_s0 || (sample_s0 && view_open)) begin
      view_crc <= crc_next_s0;
    end
  end

  // Open and close views
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_open <= 1'b0;
    end else if (open_s0 || split_s0 || close_s0) begin
      view_open <= open_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_drop <= 1'b0;
      view_kv_seq <= 1'b0;
      view_number <= '0;
      kv_known <= 1'b0;
      kv_last <= 1'b0;
    end else if (open_s0) begin
      view_drop <= !ctrl_ingest_cfg.enable;
      view_kv_seq <= kv_seq_s0;
      view_number <= hdr_view_s0;
      kv_known <= 1'b1;
      kv_last <= hdr_kv_s0;
    end
  end

  // The first view after reset writes history bank 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_bank <= 1'b1;
    end else if (open_s0) begin
      view_bank <= !view_bank;
    end
  end

  // Count forwarded samples and extras
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_count <= '0;
      view_full  <= 1'b0;
      view_long  <= 1'b0;
    end else if (open_s0) begin
      view_count <= '0;
      view_full  <= 1'b0;
      view_long  <= 1'b0;
    end else if (forward_s0) begin
      view_count <= view_count + 1'b1;
      view_full  <= last_chan_s0;
    end else if (extra_s0) begin
      view_long <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_upper <= 1'b0;
      view_half_index <= '0;
    end else if (open_s0) begin
      view_upper <= 1'b0;
      view_half_index <= '0;
    end else if (forward_s0) begin
      view_upper <= view_upper || last_lower_s0;
      view_half_index <= last_lower_s0 ? '0 : view_half_index + 1'b1;
    end
  end

  // Build the beat for the view output
  assign beat_valid_s0 = open_s0 || split_s0 || close_s0 || forward_s0;
  assign push_s0 = open_s0 ? ctrl_ingest_cfg.enable : beat_valid_s0 && !view_drop;

  always_comb begin
    trl_status_t status;
    int_smp_t    sample;

    status = '0;
    status.samples = view_count;
    status.crc_err = close_s0 && !crc_match_s0;
    status.short_view = !view_full;
    status.long_view = view_long;
    status.no_trailer = split_s0;
    status.kv_seq = view_kv_seq;

    sample = '0;
    sample.slice = slice_s0;
    sample.code = smp_code_s0;

    beat_s0 = '0;
    if (open_s0) begin
      beat_s0.kind = BEAT_HEADER;
      beat_s0.data = in_data_s0;
    end else if (split_s0 || close_s0) begin
      beat_s0.kind = BEAT_TRAILER;
      beat_s0.data = status;
    end else begin
      beat_s0.kind = BEAT_SAMPLE;
      beat_s0.chan = view_count[CHAN_W-1:0];
      beat_s0.flags.tag_err = smp_tag_s0 != slice_s0;
      beat_s0.data = sample;
    end
  end

  // Raise framing events
  always_comb begin
    events_s0 = '0;
    events_s0.view_in = open_s0;
    events_s0.view_dropped = open_s0 && !ctrl_ingest_cfg.enable;
    events_s0.kv_seq = open_s0 && kv_seq_s0;
    events_s0.orphan = orphan_s0;
    events_s0.crc_err = close_s0 && !crc_match_s0;
    events_s0.short_view = (split_s0 || close_s0) && !view_full;
    events_s0.long_view = (split_s0 || close_s0) && view_long;
    events_s0.no_trailer = split_s0;
    events_s0.tag_err = forward_s0 && (smp_tag_s0 != slice_s0);
  end

  // Register stage s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      push_s1 <= 1'b0;
      sample_s1 <= 1'b0;
      received_s1 <= 1'b0;
      advance_s1 <= 1'b0;
      events_s1 <= '0;
    end else begin
      beat_valid_s1 <= beat_valid_s0;
      push_s1 <= push_s0;
      sample_s1 <= forward_s0;
      received_s1 <= close_s0;
      advance_s1 <= split_s0 || (close_s0 && !crc_match_s0);
      events_s1 <= events_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_good_s1 <= 1'b0;
      bank_s1 <= 1'b0;
      upper_s1 <= 1'b0;
      last_chan_s1 <= 1'b0;
    end else if (beat_valid_s0) begin
      crc_good_s1 <= crc_match_s0;
      bank_s1 <= view_bank;
      upper_s1 <= view_upper;
      last_chan_s1 <= last_chan_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s0) begin
      beat_s1 <= beat_s0;
      view_s1 <= view_number;
      half_index_s1 <= view_half_index;
    end
  end

  // Check view number at a received trailer with good CRC
  assign gap_s1 = received_s1 && crc_good_s1 && expected_known && (view_s1 != expected_view);
  assign missing_s1 = view_s1 - expected_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_known <= 1'b0;
      expected_view  <= '0;
    end else if (received_s1 && crc_good_s1) begin
      expected_known <= 1'b1;
      expected_view  <= view_s1 + 1'b1;
    end else if (advance_s1 && expected_known) begin
      expected_view <= expected_view + 1'b1;
    end
  end

  // Check saturation and mark the gap
  assign smp_code_s1 = beat_s1.data[CODE_W-1:0];

  always_comb begin
    beat_next_s1 = beat_s1;
    status_s1 = trl_status_t'(beat_s1.data);
    if (beat_s1.kind == BEAT_TRAILER) begin
      status_s1.gap = gap_s1;
      beat_next_s1.data = status_s1;
    end
    if (beat_s1.kind == BEAT_SAMPLE) begin
      beat_next_s1.flags.sat_in = smp_code_s1 >= ctrl_ingest_cfg.sat_level;
    end
  end

  // Register stage s2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      push_s2 <= 1'b0;
      sample_s2 <= 1'b0;
      events_s2 <= '0;
      missing_s2 <= '0;
    end else begin
      beat_valid_s2 <= beat_valid_s1;
      push_s2 <= push_s1;
      sample_s2 <= sample_s1;
      events_s2 <= '0;
      events_s2.gap <= gap_s1;
      events_s2.missing <= gap_s1;
      events_s2.sat <= sample_s1 && beat_next_s1.flags.sat_in;
      missing_s2 <= gap_s1 ? missing_s1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      beat_s2 <= beat_next_s1;
    end
  end

  // Look up channel history
  vhc_ingest_stuck #(
      .NUM_CONV(NUM_CONV)
  ) u_stuck (
      .clk            (clk),
      .rst_n          (rst_n),
      .stuck_views    (ctrl_ingest_cfg.stuck_views),
      .lookup_valid_s1(sample_s1),
      .lookup_bank_s1 (bank_s1),
      .lookup_upper_s1(upper_s1),
      .lookup_index_s1(half_index_s1),
      .lookup_code_s1 (smp_code_s1[HIST_CODE_W-1:0]),
      .lookup_last_s1 (last_chan_s1),
      .stuck_s3       (stuck_s3)
  );

  // Register stage s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s3 <= 1'b0;
      push_s3 <= 1'b0;
      sample_s3 <= 1'b0;
    end else begin
      beat_valid_s3 <= beat_valid_s2;
      push_s3 <= push_s2;
      sample_s3 <= sample_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s2) begin
      beat_s3 <= beat_s2;
    end
  end

  // Register stage s4 with the stuck flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s4   <= 1'b0;
      events_s4 <= '0;
    end else begin
      push_s4 <= push_s3;
      events_s4 <= '0;
      events_s4.stuck <= sample_s3 && stuck_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s3) begin
      beat_s4 <= beat_s3;
      beat_s4.flags.stuck <= sample_s3 && stuck_s3;
    end
  end

  // Queue beats for the datapath
  vhc_fifo #(
      .DEPTH  (INGEST_FIFO_DEPTH),
      .WIDTH  (BEAT_W),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_s4),
      .push_ready(fifo_push_ready),
      .push_data (beat_s4),
      .pop_valid (ingest_correct_valid),
      .pop_ready (correct_ingest_ready),
      .pop_data  (ingest_correct_beat),
      .count     (fifo_count)
  );

  // Report events and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_ctrl_events  <= '0;
      ingest_ctrl_missing <= '0;
      ingest_ctrl_empty   <= 1'b1;
    end else begin
      ingest_ctrl_events <= events_s1 | events_s2 | events_s4;
      ingest_ctrl_missing <= missing_s2;
      ingest_ctrl_empty <= !in_valid_s0 && !push_s1 && !push_s2 && !push_s3 && !push_s4
          && (fifo_count == '0);
    end
  end

  assign ingest_ctrl_view_open = view_open;

endmodule
