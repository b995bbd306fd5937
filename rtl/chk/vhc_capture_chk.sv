// Capture engine checker

module vhc_capture_chk
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_CONV = 512
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_capture_arm,
    input cap_state_e                   capture_ctrl_state,
    input events_t                      capture_ctrl_events,
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t                         engine_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         capture_table_own,
    input logic                         capture_table_own_set,
    input chan_table_e                  capture_table_own_table,
    input logic                         capture_table_wr_valid,
    input logic        [    CHAN_W-1:0] capture_table_wr_chan,
    input logic                         capture_table_done,
    input logic                         capture_table_prior_valid,
    input logic        [    CHAN_W-1:0] capture_table_prior_chan,
    input logic                         table_capture_prior_ready,
    input logic                         table_capture_prior_rsp_valid,
    input logic                         accum_engine_pass_valid,
    input logic                         capture_recip_valid,
    input logic        [RECIP_IN_W-1:0] capture_recip_operand
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned LIMIT_W = FRAMES_W + CODE_W;

  logic                  reset_armed;

  logic                  reset_seen;
  logic                  checks_off;
  logic                  capturing;
  logic                  mean_mode;
  logic                  flat_mode;
  logic    [LIMIT_W-1:0] low_limit;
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

  assign capturing  = capture_ctrl_state == CAP_ARMED || capture_ctrl_state == CAP_PASS;
  assign mean_mode  = engine_cfg.cap_mode == CAP_DARK_MEAN;
  assign flat_mode  = engine_cfg.cap_mode == CAP_FLAT;
  assign low_limit  = LIMIT_W'(engine_cfg.cap_frames) * LIMIT_W'(engine_cfg.flat_min);

  always_comb begin
    own_events = '0;
    own_events.dark_outlier = 1'b1;
    own_events.leak_frame = 1'b1;
    own_events.frame_discard = 1'b1;
    own_events.reject_limit = 1'b1;
    own_events.flat_low = 1'b1;
    own_events.flat_clamp = 1'b1;
    own_events.flat_sticky = 1'b1;
    own_events.cap_error = 1'b1;
    own_events.arm_refused = 1'b1;
    own_events.cap_done = 1'b1;
  end

  // Status and events
  state_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_ctrl_state inside {CAP_IDLE, CAP_ARMED, CAP_PASS, CAP_DONE, CAP_FAILED});

  events_own_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      (capture_ctrl_events & ~own_events) == '0);

  // Ownership held from arm to the end of the capture
  own_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {capture_table_own, capture_table_wr_valid, capture_table_done, capture_table_prior_valid}
  ));

  own_while_capturing :
  assert property (@(posedge clk) disable iff (checks_off) capture_table_own == capturing);

  own_starts_at_arm :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      capture_table_own
  ) |-> $past(
      ctrl_capture_arm
  ));

  own_target_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_own ##1 capture_table_own |->
      $stable(
      capture_table_own_set
  ) && $stable(
      capture_table_own_table
  ));

  // Table writes, prior reads and completion only in the pass
  write_in_pass :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_wr_valid |-> capture_table_own && capture_ctrl_state == CAP_PASS
      && 32'(capture_table_wr_chan) < NUM_CHAN);

  prior_in_pass :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_prior_valid |-> capture_table_own && capture_ctrl_state == CAP_PASS);

  prior_held :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_prior_valid && !table_capture_prior_ready |=>
      capture_table_prior_valid && $stable(
      capture_table_prior_chan
  ));

  prior_with_word :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_ctrl_state == CAP_PASS && mean_mode |->
      table_capture_prior_rsp_valid == accum_engine_pass_valid);

  done_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_done |-> capture_table_own && !capture_table_wr_valid);

  done_ends_capture :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_table_done |=> capture_ctrl_state == CAP_DONE && !capture_table_done);

  // The reciprocal never sees zero or a flat sum that failed the low test
  recip_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(capture_recip_valid));

  recip_nonzero :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_recip_valid |-> capture_recip_operand != '0);

  recip_flat_above_low :
  assert property (@(posedge clk) disable iff (checks_off)
      capture_recip_valid && flat_mode |->
      !capture_recip_operand[RECIP_IN_W-1]
      && capture_recip_operand > RECIP_IN_W'(low_limit));

endmodule
