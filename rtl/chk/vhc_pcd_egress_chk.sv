// Photon-counting output FIFO checker

module vhc_pcd_egress_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned FIFO_COUNT_W = 10
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             matrix_egress_valid,
    input pcd_out_item_t                                    matrix_egress_item,
    input logic          [    PCD_SETS-1:0][PCD_WORD_W-1:0] table_egress_table_id,
    input logic                                             m_axis_tvalid,
    input logic                                             m_axis_tready,
    input logic          [   PCD_OUT_W-1:0]                 m_axis_tdata,
    input logic                                             m_axis_tuser,
    input logic                                             m_axis_tlast,
    input logic                                             egress_stencil_credit,
    input logic                                             egress_ctrl_empty,
    input logic                                             egress_ctrl_event_view_out,
    input logic                                             beat_valid_s1,
    input logic                                             data_push_ready,
    input logic                                             frame_push_ready,
    input logic                                             data_pop_valid,
    input logic                                             frame_pop_valid,
    input logic                                             head_pop,
    input logic          [FIFO_COUNT_W-1:0]                 data_count,
    input logic          [FIFO_COUNT_W-1:0]                 frame_count
);

  localparam int DEPTH = int'(PCD_OUT_FIFO_DEPTH);
  localparam int SHADOW_DEPTH = 2 * DEPTH;
  localparam int SHADOW_INDEX_W = $clog2(SHADOW_DEPTH);
  localparam int NEAR_FULL = DEPTH - 16;

  // Expected output beat
  typedef struct packed {
    logic                 user;
    logic                 last;
    logic [PCD_OUT_W-1:0] data;
  } expected_beat_t;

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

  logic                            axis_handshake;
  logic                            item_header;
  logic                            item_pixel;
  logic                            item_trailer;
  logic                            view_in_output;
  logic           [PCD_WORD_W-1:0] view_number;
  int                              pushed_total;
  int                              sent_total;
  int                              held;
  expected_beat_t                  expected_next;
  expected_beat_t                  shadow         [SHADOW_DEPTH];
  expected_beat_t                  shadow_head;

  assign axis_handshake = m_axis_tvalid && m_axis_tready;
  assign item_header = matrix_egress_item.view.kind == PCD_KIND_HEADER;
  assign item_pixel = matrix_egress_item.view.kind == PCD_KIND_PIXEL;
  assign item_trailer = matrix_egress_item.view.kind == PCD_KIND_TRAILER;
  assign held = pushed_total - sent_total;

  // Form the beat of each item from the output stream's field table
  always_comb begin
    expected_next = '0;
    expected_next.user = item_header;
    expected_next.last = item_trailer;
    if (item_header) begin
      expected_next.data[63:0]   = matrix_egress_item.data;
      expected_next.data[79:64]  = matrix_egress_item.view.row_len;
      expected_next.data[95:80]  = matrix_egress_item.view.num_rows;
      expected_next.data[127:96] = table_egress_table_id[matrix_egress_item.view.set];
    end else if (item_trailer) begin
      expected_next.data[7:0] = matrix_egress_item.view.status;
      expected_next.data[63:32] = matrix_egress_item.data[31:0];
      expected_next.data[95:64] = matrix_egress_item.data[63:32];
      expected_next.data[127:96] = view_number;
    end else begin
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        expected_next.data[24*b+:24] = matrix_egress_item.y[b];
      end
      expected_next.data[111:96]  = matrix_egress_item.raw_count;
      expected_next.data[127:112] = matrix_egress_item.flags;
    end
  end

  // Keep the view number and the view framing of the items
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_number <= '0;
      view_in_output <= 1'b0;
    end else if (matrix_egress_valid && item_header) begin
      view_number <= matrix_egress_item.data[PCD_WORD_W-1:0];
      view_in_output <= 1'b1;
    end else if (matrix_egress_valid && item_trailer) begin
      view_in_output <= 1'b0;
    end
  end

  // Keep a copy of every beat held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total <= 0;
      sent_total   <= 0;
    end else begin
      pushed_total <= pushed_total + int'(matrix_egress_valid);
      sent_total   <= sent_total + int'(axis_handshake);
    end
  end

  always_ff @(posedge clk) begin
    if (matrix_egress_valid) begin
      shadow[SHADOW_INDEX_W'(pushed_total)] <= expected_next;
    end
  end

  assign shadow_head = shadow[SHADOW_INDEX_W'(sent_total)];

  // Inputs known and framed
  env_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {matrix_egress_valid, m_axis_tready}
  ));

  env_item_known :
  assert property (@(posedge clk) disable iff (checks_off) matrix_egress_valid |-> !$isunknown(
      matrix_egress_item
  ) && !$isunknown(
      table_egress_table_id[matrix_egress_item.view.set]
  ));

  env_item_framed :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_egress_valid |-> (item_header && !view_in_output)
      || ((item_pixel || item_trailer) && view_in_output));

  // Control known out of reset
  control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {m_axis_tvalid, egress_stencil_credit, egress_ctrl_empty, egress_ctrl_event_view_out}
  ));

  payload_known :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  idle_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !m_axis_tvalid
      && !m_axis_tuser && !m_axis_tlast && !egress_stencil_credit);

  // AXI4-Stream master rules
  tvalid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  payload_stable :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  // Beats leave intact, formatted and in order
  beats_in_order :
  assert property (@(posedge clk) disable iff (checks_off) axis_handshake |-> held > 0
      && m_axis_tdata == shadow_head.data
      && m_axis_tuser == shadow_head.user
      && m_axis_tlast == shadow_head.last);

  // FIFO never overflows, and the framing queue keeps step with the data
  held_within_depth :
  assert property (@(posedge clk) disable iff (checks_off) held <= DEPTH);

  push_never_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      beat_valid_s1 |-> data_push_ready && frame_push_ready);

  queues_in_step :
  assert property (@(posedge clk) disable iff (checks_off) data_count == frame_count);

  frame_head_ready :
  assert property (@(posedge clk) disable iff (checks_off) data_pop_valid |-> frame_pop_valid);

  beats_accounted :
  assert property (@(posedge clk) disable iff (checks_off)
      held == int'(beat_valid_s1) + int'(data_count) + int'(m_axis_tvalid));

  empty_matches :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_empty |-> held == 0);

  // Credits and events follow handshakes by one cycle
  credit_per_beat :
  assert property (@(posedge clk) disable iff (checks_off) egress_stencil_credit == $past(
      axis_handshake
  ));

  view_out_per_trailer :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_event_view_out == $past(
      axis_handshake && m_axis_tlast
  ));

  // Output keeps the full rate while ready
  no_bubble_when_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axis_tready && data_pop_valid |=> m_axis_tvalid);

  // Interesting cases
  cover_fifo_near_full :
  cover property (@(posedge clk) disable iff (checks_off) int'(data_count) >= NEAR_FULL);

  cover_fifo_full :
  cover property (@(posedge clk) disable iff (checks_off) held == DEPTH);

  cover_trailer_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && m_axis_tlast && !m_axis_tready);

  cover_header_stalled :
  cover property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && m_axis_tuser && !m_axis_tready);

  cover_views_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off)
      axis_handshake && m_axis_tlast ##1 axis_handshake && m_axis_tuser);

  cover_stream_from_ram :
  cover property (@(posedge clk) disable iff (checks_off)
      head_pop && int'(data_count) > 8 ##1 head_pop ##1 head_pop);

endmodule
