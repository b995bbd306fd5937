// Capture control

module vhc_capture_ctrl
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1
) (
    input logic clk,
    input logic rst_n,

    // Commands, registers and table status
    input cfg_t     ctrl_capture_cfg,
    input logic     ctrl_capture_arm,
    input logic     ctrl_capture_abort,
    input tbl_vec_t table_capture_pending,
    input tbl_vec_t table_capture_valid,

    // View boundaries at the ingest framing and at the tap, only some fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input events_t ingest_capture_events,
    input tap_t    correct_capture_tap,
    // verilator lint_on UNUSEDSIGNAL

    // Engines
    output cfg_t capture_engine_cfg,
    output logic capture_dark_frame,
    output logic capture_flat_frame,
    input  logic dark_capture_leak,
    output logic capture_dark_pass_start,
    output logic capture_flat_pass_start,
    input  logic dark_capture_pass_done,
    input  logic flat_capture_pass_done,

    // Accumulator frame control
    output logic capture_accum_first,
    output logic capture_accum_minimum,
    output logic capture_accum_end_valid,
    output logic capture_accum_commit,
    input  logic accum_capture_busy,

    // Shadow ownership
    output logic        capture_table_own,
    output logic        capture_table_own_set,
    output chan_table_e capture_table_own_table,
    output logic        capture_table_done,

    // Status
    output cap_state_e                 capture_ctrl_state,
    output cap_result_e                capture_ctrl_result,
    output logic        [FRAMES_W-1:0] capture_ctrl_accepted,
    output logic        [FRAMES_W-1:0] capture_ctrl_discarded,
    output events_t                    capture_events
);

  localparam int unsigned AHEAD_W = 9;
  localparam int unsigned WINDOW_W = 2;
  localparam logic [WINDOW_W-1:0] ARM_WINDOW = 2'd3;
  localparam logic [FRAMES_W-1:0] FRAMES_MIN = 11'd64;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = 11'd1024;
  localparam logic [1:0] MODE_UNUSED = 2'd3;

  typedef enum logic [1:0] {
    PHASE_DRAIN,
    PHASE_RUN,
    PHASE_FINISH
  } phase_e;

  cap_state_e                 state;
  cap_state_e                 state_next;
  cap_result_e                result;
  cap_result_e                result_next;
  cap_result_e                arm_reason;
  phase_e                     phase;
  phase_e                     phase_next;
  logic        [FRAMES_W-1:0] accepted;
  logic        [FRAMES_W-1:0] accepted_next;
  logic        [FRAMES_W-1:0] discarded;
  logic        [FRAMES_W-1:0] discarded_next;
  logic        [FRAMES_W-1:0] discard_limit;
  cfg_t                       cfg_q;

  logic                       arm_set;
  logic                       arm_flat;
  logic                       arm_bad_config;
  logic                       arm_pending;
  logic                       arm_no_prior;
  logic                       arm_accept;
  logic                       arm_refuse;
  logic                       abort_hit;

  logic                       tap_header;
  logic                       tap_trailer;

  // Only the usability bits of the trailer status are read
  // verilator lint_off UNUSEDSIGNAL
  trl_status_t                tap_status;
  // verilator lint_on UNUSEDSIGNAL
  logic                       view_forwarded;
  logic        [ AHEAD_W-1:0] views_ahead;
  logic        [ AHEAD_W-1:0] views_ahead_next;
  logic        [ AHEAD_W-1:0] views_skip;
  logic        [WINDOW_W-1:0] arm_window;
  logic                       split_q;
  logic                       window_skip;
  logic                       skip_take;
  logic                       set_match;
  logic                       frame_start;
  logic                       in_frame;
  logic                       frame_first;

  logic                       trailer_s1;
  logic                       unusable_s1;
  logic                       usable_s1;
  logic                       leak_s1;
  logic                       decide_s1;
  logic                       accept_s1;

  logic                       pass_done;
  logic                       pass_start_next;
  logic                       pass_start;
  logic                       table_done;
  logic                       fail;
  events_t                    events_next;

  // Check an arm request against the live registers and table status
  assign arm_set = ctrl_capture_cfg.cap_set;
  assign arm_flat = ctrl_capture_cfg.cap_mode == CAP_FLAT;
  assign arm_bad_config = (ctrl_capture_cfg.cap_mode == cap_mode_e'(MODE_UNUSED))
      || (arm_set && NUM_SETS < 2)
      || (ctrl_capture_cfg.cap_frames < FRAMES_MIN)
      || (ctrl_capture_cfg.cap_frames > FRAMES_MAX);
  assign arm_pending = table_capture_pending[{1'b0, arm_set, arm_flat}]
      || table_capture_pending[{1'b0, arm_set, 1'b0}];
  assign arm_no_prior = (ctrl_capture_cfg.cap_mode != CAP_DARK_MIN)
      && !table_capture_valid[{1'b0, arm_set, 1'b0}];

  always_comb begin
    arm_reason = CAP_RES_NONE;
    if (state == CAP_ARMED || state == CAP_PASS) begin
      arm_reason = CAP_RES_BUSY;
    end else if (arm_bad_config) begin
      arm_reason = CAP_RES_BAD_CONFIG;
    end else if (arm_pending) begin
      arm_reason = CAP_RES_BUSY;
    end else if (arm_no_prior) begin
      arm_reason = CAP_RES_NO_PRIOR;
    end
  end

  assign arm_accept = ctrl_capture_arm && arm_reason == CAP_RES_NONE;
  assign arm_refuse = ctrl_capture_arm && arm_reason != CAP_RES_NONE;

  // Judge the frame one cycle after its trailer, when the leak count is final
  assign usable_s1 = !unusable_s1;
  assign leak_s1 = cfg_q.cap_mode == CAP_DARK_MEAN && dark_capture_leak;
  assign accept_s1 = usable_s1 && !leak_s1;
  assign discard_limit = (cfg_q.cap_discard_limit == '0) ? FRAMES_W'(1) : cfg_q.cap_discard_limit;

  assign pass_done = (cfg_q.cap_mode == CAP_FLAT) ? flat_capture_pass_done : dark_capture_pass_done;

  // Sequence arm, abort, frames and pass, in that order of precedence
  always_comb begin
    state_next = state;
    result_next = result;
    phase_next = phase;
    accepted_next = accepted;
    discarded_next = discarded;
    pass_start_next = 1'b0;
    fail = 1'b0;

    if (arm_refuse) begin
      result_next = arm_reason;
    end else if (arm_accept) begin
      state_next = CAP_ARMED;
      result_next = CAP_RES_NONE;
      accepted_next = '0;
      discarded_next = '0;
    end

    abort_hit = ctrl_capture_abort && state_next == CAP_ARMED;
    if (abort_hit) begin
      state_next  = CAP_IDLE;
      result_next = CAP_RES_ABORTED;
    end

    decide_s1 = trailer_s1 && state == CAP_ARMED && !abort_hit;
    if (decide_s1) begin
      if (accept_s1) begin
        accepted_next = accepted + 1'b1;
        if (accepted_next == cfg_q.cap_frames) begin
          state_next = CAP_PASS;
          phase_next = PHASE_DRAIN;
        end
      end else begin
        discarded_next = discarded + 1'b1;
        if (discarded_next >= discard_limit) begin
          state_next = CAP_FAILED;
          result_next = CAP_RES_DISCARD_LIMIT;
          fail = 1'b1;
        end
      end
    end

    if (state == CAP_PASS) begin
      case (phase)
        PHASE_DRAIN: begin
          if (!accum_capture_busy) begin
            phase_next = PHASE_RUN;
            pass_start_next = 1'b1;
          end
        end
        PHASE_RUN: begin
          if (pass_done) begin
            phase_next = PHASE_FINISH;
          end
        end
        default: begin
          state_next  = CAP_DONE;
          result_next = CAP_RES_OK;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= CAP_IDLE;
      result    <= CAP_RES_NONE;
      phase     <= PHASE_DRAIN;
      accepted  <= '0;
      discarded <= '0;
    end else begin
      state     <= state_next;
      result    <= result_next;
      phase     <= phase_next;
      accepted  <= accepted_next;
      discarded <= discarded_next;
    end
  end

  // Sample the capture registers at arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (arm_accept) begin
      cfg_q <= ctrl_capture_cfg;
    end
  end

  // Count views opened at the framing that have not reached the tap yet
  assign tap_header = correct_capture_tap.valid && correct_capture_tap.kind == BEAT_HEADER;
  assign tap_trailer = correct_capture_tap.valid && correct_capture_tap.kind == BEAT_TRAILER;
  assign view_forwarded = ingest_capture_events.view_in && !ingest_capture_events.view_dropped;
  assign views_ahead_next = views_ahead + AHEAD_W'(view_forwarded) - AHEAD_W'(tap_header);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      views_ahead <= '0;
    end else if (view_forwarded != tap_header) begin
      views_ahead <= views_ahead_next;
    end
  end

  // Skip the views opened before the arm
  // A header reaches the framing events three cycles after s_axis accepts it, and four when it
  // closes an open view, right after the view's NO_TRAILER event. Views that open in the first
  // two cycles after the arm are skipped, and in the third only one whose header closed a view.
  // The cut then falls on the arm cycle for both kinds of header.
  assign skip_take = state == CAP_ARMED && tap_header && views_skip != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else begin
      split_q <= ingest_capture_events.no_trailer;
    end
  end

  assign window_skip = view_forwarded && (arm_window > WINDOW_W'(1) ||
      (arm_window == WINDOW_W'(1) && split_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      views_skip <= '0;
      arm_window <= '0;
    end else if (arm_accept) begin
      views_skip <= views_ahead_next;
      arm_window <= ARM_WINDOW;
    end else begin
      views_skip <= views_skip + AHEAD_W'(window_skip) - AHEAD_W'(skip_take);
      if (arm_window != '0) begin
        arm_window <= arm_window - 1'b1;
      end
    end
  end

  // Open a frame at a header of the capture's set
  assign set_match = (NUM_SETS < 2) || (correct_capture_tap.set == cfg_q.cap_set);
  assign frame_start = tap_header && state == CAP_ARMED && state_next == CAP_ARMED
      && views_skip == '0 && set_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      frame_first <= 1'b0;
    end else if (state_next != CAP_ARMED) begin
      in_frame <= 1'b0;
    end else if (tap_header) begin
      in_frame <= frame_start;
      frame_first <= accepted_next == '0;
    end else if (tap_trailer) begin
      in_frame <= 1'b0;
    end
  end

  // Register the trailer of a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_s1 <= 1'b0;
    end else begin
      trailer_s1 <= tap_trailer && in_frame;
    end
  end

  assign tap_status = trl_status_t'(correct_capture_tap.status);

  always_ff @(posedge clk) begin
    if (tap_trailer) begin
      unusable_s1 <= tap_status.crc_err || tap_status.short_view || tap_status.long_view ||
          tap_status.no_trailer;
    end
  end

  // Start the pass and mark the table complete after its last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start <= 1'b0;
      table_done <= 1'b0;
    end else begin
      pass_start <= pass_start_next;
      table_done <= state == CAP_PASS && phase == PHASE_RUN && pass_done;
    end
  end

  // Raise events
  always_comb begin
    events_next = '0;
    events_next.arm_refused = arm_refuse;
    events_next.frame_discard = decide_s1 && !accept_s1;
    events_next.leak_frame = decide_s1 && leak_s1;
    events_next.cap_error = fail;
    events_next.cap_done = state == CAP_PASS && phase == PHASE_FINISH;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_events <= '0;
    end else begin
      capture_events <= events_next;
    end
  end

  // Drive outputs
  assign capture_engine_cfg = cfg_q;
  assign capture_dark_frame = in_frame && cfg_q.cap_mode != CAP_FLAT;
  assign capture_flat_frame = in_frame && cfg_q.cap_mode == CAP_FLAT;
  assign capture_dark_pass_start = pass_start && cfg_q.cap_mode != CAP_FLAT;
  assign capture_flat_pass_start = pass_start && cfg_q.cap_mode == CAP_FLAT;

  assign capture_accum_first = frame_first;
  assign capture_accum_minimum = cfg_q.cap_mode == CAP_DARK_MIN;
  assign capture_accum_end_valid = decide_s1;
  assign capture_accum_commit = accept_s1;

  assign capture_table_own = state == CAP_ARMED || state == CAP_PASS;
  assign capture_table_own_set = cfg_q.cap_set;
  assign capture_table_own_table = (cfg_q.cap_mode == CAP_FLAT) ? TBL_FLAT : TBL_DARK;
  assign capture_table_done = table_done;

  assign capture_ctrl_state = state;
  assign capture_ctrl_result = result;
  assign capture_ctrl_accepted = accepted;
  assign capture_ctrl_discarded = discarded;

endmodule
