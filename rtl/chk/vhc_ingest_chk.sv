// Ingest checker

module vhc_ingest_chk
  import vhc_pkg::*;
#(
    parameter  int unsigned NUM_SETS     = 1,
    parameter  int unsigned NUM_CONV     = 512,
    parameter  int unsigned READY_LIMIT  = INGEST_FIFO_DEPTH - 8,
    localparam int unsigned FIFO_COUNT_W = $clog2(INGEST_FIFO_DEPTH) + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic    [      AXIS_W-1:0] s_axis_tdata,
    input logic                       s_axis_tuser,
    input logic                       s_axis_tlast,
    input logic                       ingest_correct_valid,
    input beat_t                      ingest_correct_beat,
    input logic                       correct_ingest_ready,
    input events_t                    ingest_ctrl_events,
    input logic    [      VIEW_W-1:0] ingest_ctrl_missing,
    input logic                       fifo_push_valid,
    input logic                       fifo_push_ready,
    input logic    [FIFO_COUNT_W-1:0] fifo_count,
    input logic                       split_s0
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

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned COUNT_W = 16;

  logic                      accept;
  logic                      input_view_open;
  logic                      out_fire;
  logic                      out_view_open;
  logic        [COUNT_W-1:0] out_next_chan;
  logic        [SLICE_W-1:0] out_view_slice;
  logic        [SLICE_W-1:0] out_sample_slice;
  logic        [        8:0] out_sample_reserved;
  trl_status_t               out_status;
  logic        [SLICE_W-1:0] out_header_slice;
  events_t                   owned_events;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign out_fire = ingest_correct_valid && correct_ingest_ready;
  assign out_sample_slice = ingest_correct_beat.data[CODE_W+:SLICE_W];
  assign out_sample_reserved = ingest_correct_beat.data[AXIS_W-1:CODE_W+SLICE_W];
  assign out_status = trl_status_t'(ingest_correct_beat.data);
  assign out_header_slice = ingest_correct_beat.data[SLICE_W-1:0];

  // Follow framing of accepted input beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_view_open <= 1'b0;
    end else if (accept && (s_axis_tuser || s_axis_tlast)) begin
      input_view_open <= s_axis_tuser;
    end
  end

  // Follow framing of output beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_view_open  <= 1'b0;
      out_next_chan  <= '0;
      out_view_slice <= '0;
    end else if (out_fire) begin
      case (ingest_correct_beat.kind)
        BEAT_HEADER: begin
          out_view_open  <= 1'b1;
          out_next_chan  <= '0;
          out_view_slice <= out_header_slice;
        end
        BEAT_TRAILER: begin
          out_view_open <= 1'b0;
        end
        default: begin
          out_next_chan <= out_next_chan + 1'b1;
        end
      endcase
    end
  end

  // No beat accepted during reset
  ready_low_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !s_axis_tready);

  tready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(s_axis_tready));

  // Testbench side of the input handshake
  tvalid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(s_axis_tvalid));

  tpayload_known :
  assert property (@(posedge clk) disable iff (checks_off) s_axis_tvalid |-> !$isunknown(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  tvalid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  tpayload_stable :
  assert property (@(posedge clk) disable iff (checks_off) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ));

  // Ready whenever the FIFO has room for every beat in flight
  ready_when_room :
  assert property (@(posedge clk) disable iff (checks_off)
      fifo_count <= FIFO_COUNT_W'(READY_LIMIT) && !(accept && s_axis_tuser && input_view_open)
      |=> s_axis_tready);

  // A header that closes a view holds the input register for exactly one cycle
  ready_low_while_split :
  assert property (@(posedge clk) disable iff (checks_off) split_s0 |-> !s_axis_tready);

  split_one_cycle :
  assert property (@(posedge clk) disable iff (checks_off) split_s0 |=> !split_s0);

  // FIFO never overflows
  no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) fifo_push_valid |-> fifo_push_ready);

  // Output handshake
  out_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ingest_correct_valid));

  out_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) ingest_correct_valid |-> !$isunknown(
      ingest_correct_beat
  ));

  out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid && !correct_ingest_ready |=> ingest_correct_valid && $stable(
      ingest_correct_beat
  ));

  // Output view order
  out_kind_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid |-> ingest_correct_beat.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});

  header_outside_view :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_HEADER |-> !out_view_open);

  sample_in_view :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_SAMPLE |-> out_view_open);

  sample_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_SAMPLE
      |-> COUNT_W'(ingest_correct_beat.chan) == out_next_chan
          && out_next_chan < COUNT_W'(NUM_CHAN));

  sample_slice :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_SAMPLE
      |-> out_sample_slice == out_view_slice + ingest_correct_beat.chan[SLICE_W-1:0]
          && out_sample_reserved == '0);

  trailer_in_view :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_TRAILER |-> out_view_open);

  trailer_counts_samples :
  assert property (@(posedge clk) disable iff (checks_off)
      out_fire && ingest_correct_beat.kind == BEAT_TRAILER
      |-> out_status.samples == out_next_chan
          && out_status.short_view == (out_next_chan < COUNT_W'(NUM_CHAN)));

  trailer_own_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid && ingest_correct_beat.kind == BEAT_TRAILER
      |-> {out_status.reserved, out_status.slice_valid, out_status.flat_valid,
           out_status.dark_valid, out_status.set, out_status.slice_bank,
           out_status.flat_bank, out_status.dark_bank} == '0
          && !(out_status.crc_err && out_status.no_trailer)
          && !(out_status.gap && (out_status.crc_err || out_status.no_trailer))
          && !(out_status.short_view && out_status.long_view)
          && !(NUM_SETS == 1 && out_status.kv_seq));

  framing_beats_plain :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid && ingest_correct_beat.kind != BEAT_SAMPLE
      |-> ingest_correct_beat.chan == '0 && ingest_correct_beat.flags == '0);

  // Events owned by ingest only
  always_comb begin
    owned_events = '0;
    owned_events.crc_err = 1'b1;
    owned_events.gap = 1'b1;
    owned_events.missing = 1'b1;
    owned_events.short_view = 1'b1;
    owned_events.long_view = 1'b1;
    owned_events.no_trailer = 1'b1;
    owned_events.orphan = 1'b1;
    owned_events.tag_err = 1'b1;
    owned_events.sat = 1'b1;
    owned_events.stuck = 1'b1;
    owned_events.kv_seq = 1'b1;
    owned_events.view_dropped = 1'b1;
    owned_events.view_in = 1'b1;
  end

  events_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {ingest_ctrl_events, ingest_ctrl_missing}
  ));

  events_owned :
  assert property (@(posedge clk) disable iff (checks_off) (ingest_ctrl_events & ~owned_events) == '0);

  missing_with_event :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_ctrl_events.missing == (ingest_ctrl_missing != '0)
      && ingest_ctrl_events.missing == ingest_ctrl_events.gap);

endmodule
