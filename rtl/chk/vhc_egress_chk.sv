// Output stream checker

module vhc_egress_chk
  import vhc_pkg::*;
#(
    parameter int unsigned COUNT_W = 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    correct_egress_valid,
    // The channel number is not sent on the output
    // verilator lint_off UNUSEDSIGNAL
    input out_beat_t               correct_egress_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    egress_correct_credit,
    input logic                    fifo_push_ready,
    input logic      [COUNT_W-1:0] fifo_count,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic      [ AXIS_W-1:0] m_axis_tdata,
    input logic                    m_axis_tuser,
    input logic                    m_axis_tlast,
    input events_t                 egress_ctrl_events,
    input logic                    egress_ctrl_empty
);

  localparam int TOTAL_W = 32;

  // Entries the output FIFO can hold while the output has always been ready: its prefetch buffer
  localparam int READY_DEPTH = 4;

  logic                     axis_handshake;
  logic       [TOTAL_W-1:0] pushed_total;
  logic       [TOTAL_W-1:0] sent_total;
  events_t                  view_out_only;
  logic                     tracking;
  logic                     tracked_send;
  logic       [TOTAL_W-1:0] tracked_sequence;
  beat_kind_e               tracked_kind;
  logic                     ready_always;
  logic       [       31:0] tracked_data;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic                     reset_armed;
  logic                     reset_seen;
  logic                     checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign axis_handshake = m_axis_tvalid && m_axis_tready;

  always_comb begin
    view_out_only = '0;
    view_out_only.view_out = 1'b1;
  end

  // Count beats in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total <= '0;
    end else if (correct_egress_valid) begin
      pushed_total <= pushed_total + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_total <= '0;
    end else if (axis_handshake) begin
      sent_total <= sent_total + 1'b1;
    end
  end

  // Follow one beat at a time from the datapath to the output
  assign tracked_send = tracking && axis_handshake && (sent_total == tracked_sequence);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracked_send) begin
      tracking <= 1'b0;
    end else if (correct_egress_valid && !tracking) begin
      tracking <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (correct_egress_valid && !tracking) begin
      tracked_sequence <= pushed_total;
      tracked_kind     <= correct_egress_beat.kind;
      tracked_data     <= correct_egress_beat.data;
    end
  end

  // Note whether the output has been ready in every cycle since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_always <= 1'b1;
    end else if (!m_axis_tready) begin
      ready_always <= 1'b0;
    end
  end

  // Control known out of reset
  tvalid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(m_axis_tvalid));

  tready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(m_axis_tready));

  payload_known :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  credit_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(egress_correct_credit));

  // AXI4-Stream master rules
  tvalid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  payload_stable :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  header_not_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid |-> !(m_axis_tuser && m_axis_tlast));

  idle_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !m_axis_tvalid);

  // Tracked beat leaves intact, in its place
  tracked_beat_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      tracked_send |-> m_axis_tdata == tracked_data
      && m_axis_tuser == (tracked_kind == BEAT_HEADER)
      && m_axis_tlast == (tracked_kind == BEAT_TRAILER));

  // Queue stays short while the output is always ready
  ready_queue_short :
  assert property (@(posedge clk) disable iff (checks_off)
      ready_always |-> fifo_count <= COUNT_W'(READY_DEPTH));

  // Queue never overflows
  push_never_full :
  assert property (@(posedge clk) disable iff (checks_off) correct_egress_valid |-> fifo_push_ready);

  count_in_range :
  assert property (@(posedge clk) disable iff (checks_off) fifo_count <= COUNT_W'(EGRESS_FIFO_DEPTH));

  beats_accounted :
  assert property (@(posedge clk) disable iff (checks_off)
      pushed_total - sent_total == TOTAL_W'(fifo_count) + TOTAL_W'(m_axis_tvalid));

  empty_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      egress_ctrl_empty == (pushed_total == sent_total));

  // Credits and events follow handshakes
  credit_per_handshake :
  assert property (@(posedge clk) disable iff (checks_off) egress_correct_credit == $past(
      axis_handshake
  ));

  view_out_per_trailer :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_events.view_out == $past(
      axis_handshake && m_axis_tlast
  ));

  own_events_only :
  assert property (@(posedge clk) disable iff (checks_off) (egress_ctrl_events & ~view_out_only) == '0);

endmodule
