// Bad-channel handler checker

module vhc_badchan_chk
  import vhc_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 128,
    parameter int unsigned PTR_W        = 8,
    parameter int unsigned RUN_W        = 7,
    parameter int unsigned READ_LATENCY = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  correct_badchan_valid,
    input out_beat_t             correct_badchan_beat,
    input logic                  badchan_egress_valid,
    input out_beat_t             badchan_egress_beat,
    input events_t               badchan_ctrl_events,
    input logic      [PTR_W-1:0] write_ptr,
    input logic      [PTR_W-1:0] release_ptr,
    input logic      [PTR_W-1:0] read_ptr,
    input logic                  read_enable,
    input logic                  in_bad,
    input logic                  in_release,
    input logic                  run_start,
    input logic      [RUN_W-1:0] sample_run,
    input logic                  run_end_we,
    input logic                  run_end_re,
    input logic      [RUN_W-1:0] run_end_raddr,
    input logic                  view_interp
);

  localparam int TOTAL_W = 32;
  localparam int SHADOW_W = 8;
  localparam int SHADOW_DEPTH = 2 ** SHADOW_W;
  localparam int RUN_DEPTH = 2 ** RUN_W;

  // A released beat sits at most BUFFER_DEPTH - 2 reads behind the read pointer, is read in the
  // cycle after the release, and then takes the read pipeline
  localparam int DRAIN_LIMIT = BUFFER_DEPTH - 1 + READ_LATENCY;

  // Flags that the handler must pass unchanged
  localparam logic [31:0] KEPT_FLAGS = 32'h3F00_0000;

  logic                     checks_off;
  logic                     reset_armed;
  logic                     reset_seen;
  logic      [ TOTAL_W-1:0] cycle;
  logic      [ TOTAL_W-1:0] in_total;
  logic      [ TOTAL_W-1:0] out_total;
  logic      [   PTR_W-1:0] stored;
  logic      [   PTR_W-1:0] released;

  out_beat_t                shadow           [SHADOW_DEPTH];
  logic      [SHADOW_W-1:0] shadow_head;
  logic      [SHADOW_W-1:0] shadow_tail;
  out_beat_t                expected;
  out_smp_t                 expected_sample;
  out_smp_t                 egress_sample;
  logic                     expected_bad;
  logic                     sample_out;

  logic      [ TOTAL_W-1:0] release_stamp    [SHADOW_DEPTH];
  logic      [SHADOW_W-1:0] stamp_head;
  logic      [SHADOW_W-1:0] stamp_tail;
  logic                     stamp_pending;
  logic                     release_out;

  logic      [  SHADOW_W:0] run_users        [   RUN_DEPTH];
  logic                     run_recorded     [   RUN_DEPTH];
  events_t                  interp_fail_only;

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is checked before the edge after it.
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  always_comb begin
    interp_fail_only = '0;
    interp_fail_only.interp_fail = 1'b1;
  end

  // Count cycles and beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= '0;
      in_total  <= '0;
      out_total <= '0;
    end else begin
      cycle     <= cycle + 1'b1;
      in_total  <= in_total + TOTAL_W'(correct_badchan_valid);
      out_total <= out_total + TOTAL_W'(badchan_egress_valid);
    end
  end

  assign stored   = write_ptr - read_ptr;
  assign released = release_ptr - read_ptr;

  // Keep every accepted beat in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= '0;
      shadow_tail <= '0;
    end else begin
      if (correct_badchan_valid) begin
        shadow[shadow_tail] <= correct_badchan_beat;
        shadow_tail         <= shadow_tail + 1'b1;
      end
      if (badchan_egress_valid) begin
        shadow_head <= shadow_head + 1'b1;
      end
    end
  end

  assign expected = shadow[shadow_head];
  assign expected_sample = out_smp_t'(expected.data);
  assign egress_sample = out_smp_t'(badchan_egress_beat.data);
  assign expected_bad = expected_sample.flags.bad || expected_sample.flags.stuck
      || expected_sample.flags.tag_err;
  assign sample_out = badchan_egress_valid && badchan_egress_beat.kind == BEAT_SAMPLE;

  // Stamp each release and retire it when its releasing beat leaves
  assign release_out = badchan_egress_valid && (badchan_egress_beat.kind != BEAT_SAMPLE
      || badchan_egress_beat.chan[COLUMN_W-1:0] == '1);
  assign stamp_pending = stamp_head != stamp_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_head <= '0;
      stamp_tail <= '0;
    end else begin
      if (in_release) begin
        release_stamp[stamp_tail] <= cycle;
        stamp_tail                <= stamp_tail + 1'b1;
      end
      if (release_out) begin
        stamp_head <= stamp_head + 1'b1;
      end
    end
  end

  // Count buffered users of each run number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int run = 0; run < RUN_DEPTH; run++) begin
        run_users[run]    <= '0;
        run_recorded[run] <= 1'b0;
      end
    end else begin
      if (run_start) begin
        run_recorded[sample_run] <= 1'b0;
      end
      if (run_end_we) begin
        run_recorded[sample_run] <= 1'b1;
      end
      if (in_bad && !(run_end_re && run_end_raddr == sample_run)) begin
        run_users[sample_run] <= run_users[sample_run] + 1'b1;
      end
      if (run_end_re && !(in_bad && run_end_raddr == sample_run)) begin
        run_users[run_end_raddr] <= run_users[run_end_raddr] - 1'b1;
      end
    end
  end

  // Control known out of reset
  in_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(correct_badchan_valid));

  in_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) correct_badchan_valid |-> !$isunknown(
      correct_badchan_beat
  ));

  out_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(badchan_egress_valid));

  out_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) badchan_egress_valid |-> !$isunknown(
      badchan_egress_beat
  ));

  events_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(badchan_ctrl_events));

  in_kind_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_badchan_valid |-> correct_badchan_beat.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});

  // Row buffer never overflows and reads only released beats
  buffer_in_range :
  assert property (@(posedge clk) disable iff (checks_off) stored <= PTR_W'(BUFFER_DEPTH - 1));

  release_within_stored :
  assert property (@(posedge clk) disable iff (checks_off) released <= stored);

  read_released_only :
  assert property (@(posedge clk) disable iff (checks_off)
      read_enable |-> read_ptr != write_ptr && (read_ptr != release_ptr || in_release));

  // Every beat leaves once, in order
  beats_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      in_total - out_total <= BUFFER_DEPTH - 1 + READ_LATENCY + 1);

  out_has_beat :
  assert property (@(posedge clk) disable iff (checks_off) badchan_egress_valid |-> in_total != out_total);

  out_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      badchan_egress_valid |-> badchan_egress_beat.kind == expected.kind
      && badchan_egress_beat.chan == expected.chan);

  frame_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      badchan_egress_valid && badchan_egress_beat.kind != BEAT_SAMPLE
      |-> badchan_egress_beat.data == expected.data);

  // Held beats drain without further input
  release_drains :
  assert property (@(posedge clk) disable iff (checks_off)
      stamp_pending |-> cycle - release_stamp[stamp_head] <= DRAIN_LIMIT);

  release_leaves_stamped :
  assert property (@(posedge clk) disable iff (checks_off) release_out |-> stamp_pending);

  // Replacement rules
  kept_flags_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out |-> ((badchan_egress_beat.data ^ expected.data) & KEPT_FLAGS) == '0);

  interp_needs_bad :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && (egress_sample.flags.interp || egress_sample.flags.interp_fail)
      |-> expected_bad && view_interp);

  bad_gets_outcome :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && expected_bad && view_interp
      |-> egress_sample.flags.interp != egress_sample.flags.interp_fail);

  value_kept_unless_interp :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && !egress_sample.flags.interp |-> egress_sample.value == expected_sample.value);

  disabled_passes :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && !view_interp |-> badchan_egress_beat.data == expected.data);

  interp_exclusive :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out |-> !(egress_sample.flags.interp && egress_sample.flags.interp_fail));

  interp_fail_event :
  assert property (@(posedge clk) disable iff (checks_off)
      badchan_ctrl_events.interp_fail == (sample_out && egress_sample.flags.interp_fail));

  own_events_only :
  assert property (@(posedge clk) disable iff (checks_off)
      (badchan_ctrl_events & ~interp_fail_only) == '0);

  // A run number is reused only after its last sample has read it
  run_number_free :
  assert property (@(posedge clk) disable iff (checks_off) run_start |-> run_users[sample_run] == '0);

  run_end_once :
  assert property (@(posedge clk) disable iff (checks_off)
      run_end_we && !run_start |-> !run_recorded[sample_run]);

  run_end_before_use :
  assert property (@(posedge clk) disable iff (checks_off)
      run_end_re |-> run_recorded[run_end_raddr] && run_users[run_end_raddr] != '0);

endmodule
