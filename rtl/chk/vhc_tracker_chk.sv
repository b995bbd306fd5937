// Tracker checker

module vhc_tracker_chk
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_CONV = 512
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  track_enable,
    // verilator lint_off UNUSEDSIGNAL
    input tap_t                  correct_tracker_tap,
    input tbl_vec_t              table_tracker_pending,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  tracker_table_rd_valid,
    input logic     [CONV_W-1:0] tracker_table_rd_conv,
    input logic                  table_tracker_rd_ready,
    input logic                  table_tracker_rd_rsp_valid,
    input logic                  tracker_table_wr_valid,
    input logic     [CONV_W-1:0] tracker_table_wr_conv,
    input logic                  tracker_table_done,
    input logic                  tracker_ctrl_walking,
    input logic                  tracker_ctrl_swap_pending,
    input events_t               tracker_ctrl_events,
    input logic     [       1:0] stage_ram_read,
    input logic     [       1:0] stage_ram_write
);

  localparam int unsigned COUNT_W = CONV_W + 1;

  logic                  reset_armed;

  logic                  reset_seen;
  logic                  checks_off;
  logic                  walking_q;
  logic    [COUNT_W-1:0] written;
  logic                  slice_pending;
  events_t               own_events;

  // Arm after the first reset
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign slice_pending = table_tracker_pending[TBL_BIT_SLICE];

  always_comb begin
    own_events = '0;
    own_events.trk_frozen = 1'b1;
    own_events.trk_skip_conv = 1'b1;
    own_events.trk_swap = 1'b1;
  end

  // Count the writes of each walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      written   <= '0;
    end else begin
      walking_q <= tracker_ctrl_walking;
      if (tracker_ctrl_walking && !walking_q) begin
        written <= '0;
      end else if (tracker_table_wr_valid) begin
        written <= written + 1'b1;
      end
    end
  end

  // Outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        tracker_table_rd_valid,
        tracker_table_wr_valid,
        tracker_table_done,
        tracker_ctrl_walking,
        tracker_ctrl_swap_pending,
        tracker_ctrl_events
      }
  ));

  events_own_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      (tracker_ctrl_events & ~own_events) == '0);

  // Every converter written once per walk, in order, before the done pulse
  write_in_walk :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_wr_valid |-> tracker_ctrl_walking);

  write_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_wr_valid |->
      written < COUNT_W'(NUM_CONV) && COUNT_W'(tracker_table_wr_conv) == written);

  done_after_every_write :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_done |-> written == COUNT_W'(NUM_CONV) && !tracker_ctrl_walking
      && !tracker_table_wr_valid);

  // Slice table untouched unless tracking is enabled
  read_needs_enable :
  assert property (@(posedge clk) disable iff (checks_off) tracker_table_rd_valid |-> track_enable);

  write_needs_enable :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_wr_valid || tracker_table_done |-> track_enable);

  // No walk while a slice swap is pending
  walk_start_not_pending :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      tracker_ctrl_walking
  ) |-> !slice_pending);

  read_not_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_rd_valid |-> !slice_pending);

  write_not_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_wr_valid |-> !slice_pending);

  // Read requests held until granted, answered after the fixed latency
  read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_rd_valid && !table_tracker_rd_ready |=>
      !track_enable || (tracker_table_rd_valid && $stable(
      tracker_table_rd_conv
  )));

  read_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      tracker_table_rd_valid |-> 32'(tracker_table_rd_conv) < NUM_CONV);

  response_latency :
  assert property (@(posedge clk) disable iff (checks_off) table_tracker_rd_rsp_valid == $past(
      tracker_table_rd_valid && table_tracker_rd_ready, TBL_RD_LAT
  ));

  // Staging read and write never meet on one buffer
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    stage_no_collision :
    assert property (@(posedge clk) disable iff (checks_off)
        !(stage_ram_read[buffer] && stage_ram_write[buffer]));
  end

endmodule
