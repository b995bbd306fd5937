// Projection compressor top-level checker

module vhc_pc_top_chk
  import vhc_pc_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              rst_sync_n,
    input logic                              s_axis_tready,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic                              m_axis_tuser,
    input logic                              m_axis_tlast,
    input logic                              pwrite,
    input logic     [     PC_APB_ADDR_W-1:2] paddr_word,
    input logic     [     PC_APB_DATA_W-1:0] prdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              irq,
    input logic                              frame_predict_valid,
    input pc_kind_e                          frame_predict_kind,
    input logic     [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input logic     [   PC_WORD_COUNT_W-1:0] pack_egress_release,
    input logic     [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    input logic                              frame_ctrl_view_open,
    input logic                              frame_ctrl_idle,
    input logic                              egress_ctrl_empty,
    input logic     [     PC_NUM_EVENTS-1:0] unit_ctrl_events
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned QUIET_CYCLES = 2;
  localparam int unsigned SETTLE_CYCLES = 3;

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

  assign checks_off = !rst_sync_n || !reset_seen;

  // Note the cycles of reset and its synchronized release
  logic [QUIET_CYCLES-1:0] reset_history;
  logic                    quiet;

  always_ff @(posedge clk) begin
    reset_history <= {reset_history[QUIET_CYCLES-2:0], rst_n};
  end

  assign quiet = !rst_n || !(&reset_history);

  // Count reservations, releases and returns
  logic [TOTAL_W-1:0] reserved_total;
  logic [TOTAL_W-1:0] released_total;
  logic [TOTAL_W-1:0] returned_total;
  logic [TOTAL_W-1:0] reserve_now;
  logic [TOTAL_W-1:0] in_use;

  assign reserve_now = !frame_predict_valid ? '0 :
      (frame_predict_kind == PC_KIND_TRAILER) ? PC_RESERVE_TRAILER : PC_RESERVE_BEAT;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      reserved_total <= '0;
      released_total <= '0;
      returned_total <= '0;
    end else begin
      reserved_total <= reserved_total + reserve_now;
      released_total <= released_total + TOTAL_W'(pack_egress_release);
      returned_total <= returned_total + TOTAL_W'(egress_frame_credit_return);
    end
  end

  // The frame unit has reserved in_use words and holds PC_CREDITS minus that
  assign in_use = reserved_total + reserve_now - returned_total;

  // Count views in and out
  logic [TOTAL_W-1:0] views_in_total;
  logic [TOTAL_W-1:0] packets_out_total;
  logic [TOTAL_W-1:0] views_dropped_total;
  logic [SETTLE_CYCLES-1:0] settled_history;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      views_in_total      <= '0;
      packets_out_total   <= '0;
      views_dropped_total <= '0;
      settled_history     <= '0;
    end else begin
      views_in_total <= views_in_total + TOTAL_W'(unit_ctrl_events[PC_EV_VIEW_IN]);
      packets_out_total <= packets_out_total + TOTAL_W'(unit_ctrl_events[PC_EV_PACKET_OUT]);
      views_dropped_total <= views_dropped_total + TOTAL_W'(unit_ctrl_events[PC_EV_VIEW_DROPPED]);
      settled_history <= {
        settled_history[SETTLE_CYCLES-2:0],
        frame_ctrl_idle && egress_ctrl_empty && !frame_ctrl_view_open
      };
    end
  end

  // Ports quiet in reset and while its release is synchronized
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) quiet |-> !s_axis_tready && !pready
      && !m_axis_tvalid && !irq && !m_axis_tuser && !m_axis_tlast && !pslverr && prdata == '0);

  // Output room is never promised twice
  room_within_credits :
  assert property (@(posedge clk) disable iff (checks_off) in_use <= PC_CREDITS);

  returns_within_reservations :
  assert property (@(posedge clk) disable iff (checks_off) returned_total <= reserved_total + reserve_now);

  releases_follow_reservations :
  assert property (@(posedge clk) disable iff (checks_off)
      released_total + TOTAL_W'(pack_egress_release) <= reserved_total);

  // Every reservation comes back once the block is idle
  idle_returns_everything :
  assert property (@(posedge clk) disable iff (checks_off) frame_ctrl_idle |-> in_use == '0);

  idle_when_all_returned :
  assert property (@(posedge clk) disable iff (checks_off) in_use == '0 |-> frame_ctrl_idle);

  // STATUS.IDLE reads high exactly when no reservation is out
  // Every word held in the output buffer and every item between the frame unit and the packer
  // holds a reservation, so none out means that everything accepted has left.
  status_idle_read :
  assert property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && paddr_word == PC_REG_STATUS[PC_APB_ADDR_W-1:2]
      |-> prdata[PC_STATUS_IDLE] == $past(
      in_use == '0
  ));

  // Every view leaves once as a packet or is counted as dropped
  views_accounted :
  assert property (@(posedge clk) disable iff (checks_off)
      &settled_history |-> views_in_total == packets_out_total + views_dropped_total);

  // Interesting cases
  output_stall_cover :
  cover property (@(posedge clk) disable iff (checks_off) m_axis_tvalid && !m_axis_tready);

  input_held_cover :
  cover property (@(posedge clk) disable iff (checks_off) !s_axis_tready && in_use > PC_CREDITS - PC_RESERVE_MAX);

  room_exhausted_cover :
  cover property (@(posedge clk) disable iff (checks_off) in_use == PC_CREDITS);

  three_words_cover :
  cover property (@(posedge clk) disable iff (checks_off) pack_egress_word_count == 2'd3);

  status_busy_read_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      pready && !pwrite && paddr_word == PC_REG_STATUS[PC_APB_ADDR_W-1:2]
      && prdata[PC_STATUS_OUTPUT_EMPTY] && !prdata[PC_STATUS_IDLE]);

  settled_after_views_cover :
  cover property (@(posedge clk) disable iff (checks_off) &settled_history && views_in_total > 1);

endmodule
