// Flat capture engine

module vhc_flat_capture
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_CONV = 512,
    parameter int unsigned TAG_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Capture registers as sampled at arm, only some fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t capture_flat_cfg,
    input tap_t correct_flat_tap,
    // verilator lint_on UNUSEDSIGNAL

    // Frame control
    input logic capture_flat_frame,

    // Accumulator updates
    output logic                        flat_accum_valid,
    output logic        [   CHAN_W-1:0] flat_accum_chan,
    output logic                        flat_accum_sticky,
    output logic signed [ACC_SUM_W-1:0] flat_accum_value,

    // Gain pass
    input  logic                        capture_flat_pass_start,
    output logic                        flat_capture_pass_done,
    output logic                        flat_accum_pass_valid,
    output logic        [   CHAN_W-1:0] flat_accum_pass_chan,
    input  logic                        accum_flat_pass_valid,
    input  logic        [   CHAN_W-1:0] accum_flat_pass_chan,
    input  logic signed [ACC_SUM_W-1:0] accum_flat_pass_sum,
    input  logic                        accum_flat_pass_sticky,

    // Reciprocal of the sum
    output logic                    flat_recip_valid,
    output logic [  RECIP_IN_W-1:0] flat_recip_operand,
    output logic [       TAG_W-1:0] flat_recip_tag,
    input  logic                    recip_flat_valid,
    input  logic [RECIP_MANT_W-1:0] recip_flat_mant,
    input  logic [ RECIP_EXP_W-1:0] recip_flat_exp,
    input  logic [       TAG_W-1:0] recip_flat_tag,

    // Shadow flat table
    output logic                     flat_table_wr_valid,
    output logic        [CHAN_W-1:0] flat_table_wr_chan,
    output flat_entry_t              flat_table_wr_data,

    output events_t flat_ctrl_events
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned LIMIT_W = FRAMES_W + CODE_W;
  localparam int unsigned PRODUCT_W = LIMIT_W + RECIP_MANT_W;
  localparam int unsigned TWICE_W = GAIN_W + 2;
  localparam int unsigned GAIN_WIDE_W = TWICE_W;
  localparam int unsigned LOW_FIRST = 6;
  localparam int unsigned LOW_LAST = 15;

  localparam logic [SCALED_W:0] POINT_HALF = (SCALED_W + 1)'(1) << (SCALED_FRAC - 1);
  localparam logic signed [ACC_SUM_W-1:0] SUM_MAX = {1'b0, {(ACC_SUM_W - 1) {1'b1}}};

  // Side band through the reciprocal
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic              sticky;
  } tag_t;

  // Channel after the reciprocal, or a low channel that went around it
  typedef struct packed {
    logic              low;
    logic              sticky;
    logic [CHAN_W-1:0] chan;
  } entry_t;

  if (TAG_W != $bits(tag_t)) begin : g_tag_check
    $error("vhc_flat_capture: TAG_W must equal the width of its reciprocal tag");
  end

  // Stage names below assume the reciprocal result lands at s15
  if (RECIP_LAT != LOW_LAST - LOW_FIRST + 1) begin : g_latency_check
    $error("vhc_flat_capture: the stage plan assumes RECIP_LAT of 10");
  end

  logic                             sample_s0;
  logic signed [        SCALED_W:0] point_sum_s0;

  logic        [       LIMIT_W-1:0] low_limit;
  logic        [       LIMIT_W-1:0] target_frames;

  logic                             pass_active;
  logic        [        CHAN_W-1:0] pass_chan;

  logic                             low_s4;
  logic                             valid_s5;
  logic                             low_s5;
  logic                             sticky_s5;
  logic        [        CHAN_W-1:0] chan_s5;
  logic        [    RECIP_IN_W-1:0] sum_s5;

  logic        [LOW_LAST:LOW_FIRST] low_valid;
  logic        [        CHAN_W-1:0] low_chan          [LOW_FIRST:LOW_LAST];

  tag_t                             tag_s15;
  logic                             valid_s15;
  entry_t                           entry_s15;
  logic        [             17:16] entry_valid;
  entry_t                           entry_pipe        [             16:17];
  logic        [   RECIP_EXP_W-1:0] exp_pipe          [             16:17];

  // Low channels bypass the multiplier, so the entry pipe carries the stage valid
  // verilator lint_off UNUSEDSIGNAL
  logic                             product_valid_s17;
  // verilator lint_on UNUSEDSIGNAL

  logic        [     PRODUCT_W-1:0] product_s17;
  logic        [               5:0] shift_s17;
  logic        [     PRODUCT_W-1:0] shifted_s17;
  logic                             huge_s17;

  logic                             valid_s18;
  entry_t                           entry_s18;
  logic        [       TWICE_W-1:0] twice_s18;
  logic        [   GAIN_WIDE_W-1:0] round_s18;
  logic                             valid_s19;
  entry_t                           entry_s19;
  logic        [   GAIN_WIDE_W-1:0] gain_s19;
  logic                             over_s19;
  logic                             under_s19;

  logic                             low_event;
  logic                             sticky_event;
  logic                             clamp_event;

  // Round each sample to an integer, floor((scaled + 32) / 64)
  assign sample_s0 = correct_flat_tap.valid && correct_flat_tap.kind == BEAT_SAMPLE;
  assign point_sum_s0 = (SCALED_W + 1)'(correct_flat_tap.scaled) + $signed(POINT_HALF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_accum_valid <= 1'b0;
    end else begin
      flat_accum_valid <= sample_s0 && capture_flat_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_s0 && capture_flat_frame) begin
      flat_accum_chan <= correct_flat_tap.chan;
      flat_accum_sticky <= correct_flat_tap.flags.sat_in || correct_flat_tap.flags.stuck ||
          correct_flat_tap.flags.tag_err;
      flat_accum_value <= ACC_SUM_W'(point_sum_s0 >>> SCALED_FRAC);
    end
  end

  // Form N * FLAT_MIN and FLAT_TARGET * N once per pass
  always_ff @(posedge clk) begin
    if (capture_flat_pass_start) begin
      low_limit <= LIMIT_W'(capture_flat_cfg.cap_frames) * LIMIT_W'(capture_flat_cfg.flat_min);
      target_frames <= LIMIT_W'(capture_flat_cfg.cap_frames) * LIMIT_W'(capture_flat_cfg.flat_target);
    end
  end

  // Issue one channel per cycle
  assign flat_accum_pass_valid = pass_active;
  assign flat_accum_pass_chan  = pass_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      pass_chan   <= '0;
    end else if (capture_flat_pass_start) begin
      pass_active <= 1'b1;
      pass_chan   <= '0;
    end else if (pass_active) begin
      pass_active <= pass_chan != CHAN_W'(NUM_CHAN - 1);
      pass_chan   <= pass_chan + 1'b1;
    end
  end

  // Stage 4: test the sum against N * FLAT_MIN before anything divides by it
  assign low_s4 = accum_flat_pass_sum <= $signed({1'b0, low_limit});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= accum_flat_pass_valid;
    end
  end

  // Mark a sum at the upper limit like a flagged sample, because it may have saturated
  always_ff @(posedge clk) begin
    if (accum_flat_pass_valid) begin
      low_s5    <= low_s4;
      sticky_s5 <= accum_flat_pass_sticky || (accum_flat_pass_sum == SUM_MAX);
      chan_s5   <= accum_flat_pass_chan;
      sum_s5    <= accum_flat_pass_sum;
    end
  end

  // Stage 5: reciprocal of a sum that passed, or a delay line around it
  assign flat_recip_valid = valid_s5 && !low_s5;
  assign flat_recip_operand = sum_s5;
  assign flat_recip_tag = TAG_W'(tag_t'{chan: chan_s5, sticky: sticky_s5});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid <= '0;
    end else begin
      low_valid <= {low_valid[LOW_LAST-1:LOW_FIRST], valid_s5 && low_s5};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 && low_s5) begin
      low_chan[LOW_FIRST] <= chan_s5;
    end
  end

  for (genvar stage = LOW_FIRST + 1; stage <= LOW_LAST; stage++) begin : g_low
    always_ff @(posedge clk) begin
      if (low_valid[stage-1]) begin
        low_chan[stage] <= low_chan[stage-1];
      end
    end
  end

  // Stage 15: merge the two paths, at most one of them is valid
  assign tag_s15   = tag_t'(recip_flat_tag);
  assign valid_s15 = recip_flat_valid || low_valid[LOW_LAST];

  always_comb begin
    entry_s15 = '{low: 1'b1, sticky: 1'b0, chan: low_chan[LOW_LAST]};
    if (recip_flat_valid) begin
      entry_s15 = '{low: 1'b0, sticky: tag_s15.sticky, chan: tag_s15.chan};
    end
  end

  vhc_mul2 #(
      .A_W     (LIMIT_W),
      .B_W     (RECIP_MANT_W),
      .A_SIGNED(1'b0)
  ) u_gain_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_flat_valid),
      .a        (target_frames),
      .b        (recip_flat_mant),
      .out_valid(product_valid_s17),
      .product  (product_s17)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= {entry_valid[16], valid_s15};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s15) begin
      entry_pipe[16] <= entry_s15;
      exp_pipe[16]   <= recip_flat_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid[16]) begin
      entry_pipe[17] <= entry_pipe[16];
      exp_pipe[17]   <= exp_pipe[16];
    end
  end

  // Stage 17: twice the gain, floor(T * N * M / 2^(1 + n)), saturated
  assign shift_s17 = 6'(exp_pipe[17]) + 6'd1;
  assign shifted_s17 = product_s17 >> shift_s17;
  assign huge_s17 = |shifted_s17[PRODUCT_W-1:TWICE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s18 <= 1'b0;
    end else begin
      valid_s18 <= entry_valid[17];
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid[17]) begin
      entry_s18 <= entry_pipe[17];
      twice_s18 <= huge_s17 ? '1 : shifted_s17[TWICE_W-1:0];
    end
  end

  // Stage 18: round half up, floor((t + 1) / 2)
  assign round_s18 = (twice_s18 >> 1) + GAIN_WIDE_W'(twice_s18[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s19 <= 1'b0;
    end else begin
      valid_s19 <= valid_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s18) begin
      entry_s19 <= entry_s18;
      gain_s19  <= round_s18;
    end
  end

  // Stage 19: clamp and classify, each bad channel counted under its first cause
  assign over_s19  = gain_s19 > GAIN_WIDE_W'(capture_flat_cfg.gain_max);
  assign under_s19 = gain_s19 < GAIN_WIDE_W'(capture_flat_cfg.gain_min);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_table_wr_valid    <= 1'b0;
      flat_capture_pass_done <= 1'b0;
      low_event              <= 1'b0;
      sticky_event           <= 1'b0;
      clamp_event            <= 1'b0;
    end else begin
      flat_table_wr_valid <= valid_s19;
      flat_capture_pass_done <= valid_s19 && entry_s19.chan == CHAN_W'(NUM_CHAN - 1);
      low_event <= valid_s19 && entry_s19.low;
      sticky_event <= valid_s19 && !entry_s19.low && entry_s19.sticky;
      clamp_event <= valid_s19 && !entry_s19.low && !entry_s19.sticky && (over_s19 || under_s19);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s19) begin
      flat_table_wr_chan <= entry_s19.chan;
      flat_table_wr_data.bad <= entry_s19.low || entry_s19.sticky || over_s19 || under_s19;
      if (entry_s19.low || over_s19) begin
        flat_table_wr_data.gain <= capture_flat_cfg.gain_max;
      end else if (under_s19) begin
        flat_table_wr_data.gain <= capture_flat_cfg.gain_min;
      end else begin
        flat_table_wr_data.gain <= GAIN_W'(gain_s19);
      end
    end
  end

  // Raise events
  always_comb begin
    flat_ctrl_events = '0;
    flat_ctrl_events.flat_low = low_event;
    flat_ctrl_events.flat_sticky = sticky_event;
    flat_ctrl_events.flat_clamp = clamp_event;
  end

endmodule
