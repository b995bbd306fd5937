// Dark capture engine

module vhc_dark_capture
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_CONV = 512,
    parameter int unsigned TAG_W = 79
) (
    input logic clk,
    input logic rst_n,

    // Capture registers as sampled at arm, only some fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t capture_dark_cfg,
    input tap_t correct_dark_tap,
    // verilator lint_on UNUSEDSIGNAL

    // Frame control
    input  logic capture_dark_frame,
    output logic dark_capture_leak,

    // Accumulator updates
    output logic                        dark_accum_valid,
    output logic        [   CHAN_W-1:0] dark_accum_chan,
    output logic                        dark_accum_include,
    output logic                        dark_accum_reject,
    output logic signed [ACC_SUM_W-1:0] dark_accum_value,

    // Offset pass
    input  logic                           capture_dark_pass_start,
    output logic                           dark_capture_pass_done,
    output logic                           dark_accum_pass_valid,
    output logic        [      CHAN_W-1:0] dark_accum_pass_chan,
    input  logic                           accum_dark_pass_valid,
    input  logic        [      CHAN_W-1:0] accum_dark_pass_chan,
    input  logic signed [   ACC_SUM_W-1:0] accum_dark_pass_sum,
    input  logic        [ACC_REJECT_W-1:0] accum_dark_pass_count,

    // Prior offset from the active dark table
    output logic              dark_table_prior_valid,
    output logic [CHAN_W-1:0] dark_table_prior_chan,
    input  logic              table_dark_prior_ready,
    input  logic              table_dark_prior_rsp_valid,
    input  logic [ OFS_W-1:0] table_dark_prior_rsp_offset,

    // Reciprocal of the frame count
    output logic                    dark_recip_valid,
    output logic [  RECIP_IN_W-1:0] dark_recip_operand,
    output logic [       TAG_W-1:0] dark_recip_tag,
    input  logic                    recip_dark_valid,
    input  logic [RECIP_MANT_W-1:0] recip_dark_mant,
    input  logic [ RECIP_EXP_W-1:0] recip_dark_exp,
    input  logic [       TAG_W-1:0] recip_dark_tag,

    // Shadow dark table
    output logic              dark_table_wr_valid,
    output logic [CHAN_W-1:0] dark_table_wr_chan,
    output logic [ OFS_W-1:0] dark_table_wr_data,

    output events_t dark_ctrl_events
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned LEAK_W = 11;

  // A mean-mode sum holds at most 1,024 samples of magnitude below 2^17.
  localparam int unsigned SUM_W = DIST_W + 11;
  localparam int unsigned QUOT_W = DIST_W + 3;
  localparam int unsigned DIVISOR_W = FRAMES_W + 1;
  localparam int unsigned CHECK_W = QUOT_W + DIVISOR_W;
  localparam int unsigned OFFSET_WIDE_W = OFS_W + 2;
  localparam int unsigned PRODUCT_W = SUM_W + RECIP_MANT_W;
  localparam int unsigned SHIFT_BASE = RECIP_MANT_W - 2;

  localparam logic signed [OFFSET_WIDE_W-1:0] OFFSET_TOP = (OFFSET_WIDE_W)'((1 << OFS_W) - 1);

  // Side band through the reciprocal
  typedef struct packed {
    logic [CHAN_W-1:0]       chan;
    logic signed [SUM_W-1:0] sum;
    logic [OFS_W-1:0]        prior;
    logic                    keep;
    logic [FRAMES_W-1:0]     divisor;
  } tag_t;

  // Fields kept after the remainder check has its operands
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic [OFS_W-1:0]  prior;
    logic              keep;
  } late_t;

  if (TAG_W != $bits(tag_t)) begin : g_tag_check
    $error("vhc_dark_capture: TAG_W must equal the width of its reciprocal tag");
  end

  // Stage names below assume the reciprocal result lands at s15
  if (RECIP_LAT != 10 || TBL_RD_LAT != 4) begin : g_latency_check
    $error("vhc_dark_capture: the stage plan assumes RECIP_LAT of 10 and TBL_RD_LAT of 4");
  end

  logic                            minimum_mode;
  logic                            sample_s0;
  logic                            flagged_s0;
  logic signed [         DIFF_W:0] error_s0;
  logic signed [         DIFF_W:0] distance_s0;
  logic signed [         DIFF_W:0] threshold_s0;
  logic signed [         DIFF_W:0] above_low_s0;
  logic signed [         DIFF_W:0] below_high_s0;
  logic signed [         DIFF_W:0] over_leak_s0;
  logic                            within_s0;
  logic                            shielded_s0;
  logic                            include_s0;
  logic        [       LEAK_W-1:0] leak_seen;
  logic                            outlier_s1;

  logic                            pass_active;
  logic        [       CHAN_W-1:0] pass_chan;
  logic                            pass_issue;

  logic                            mean_valid_s4;
  logic                            min_valid_s4;
  logic        [     FRAMES_W-1:0] divisor_s4;
  logic                            keep_s4;
  tag_t                            tag_s5;
  logic                            valid_s5;

  tag_t                            tag_s15;
  logic                            stage_valid_s16;
  logic                            product_valid_s17;
  logic        [    PRODUCT_W-1:0] product_s17;
  tag_t                            tag_pipe           [16:17];
  logic        [  RECIP_EXP_W-1:0] exp_pipe           [16:17];
  logic        [              5:0] shift_s17;
  logic signed [       QUOT_W-1:0] twice_s17;

  logic        [            23:18] stage_valid;
  tag_t                            tag_s18;
  logic signed [       QUOT_W-1:0] twice_s18;
  logic signed [       QUOT_W-1:0] round_s18;
  late_t                           late_s19;
  logic signed [       QUOT_W-1:0] quotient_s19;
  logic signed [      CHECK_W-1:0] numerator_s19;
  logic        [    DIVISOR_W-1:0] divisor2_s19;
  logic signed [      CHECK_W-1:0] product_s19;
  late_t                           late_s20;
  logic signed [      CHECK_W-1:0] numerator_s20;
  logic signed [      CHECK_W-1:0] product_s20;
  logic signed [OFFSET_WIDE_W-1:0] offset_s20;
  logic        [    DIVISOR_W-1:0] divisor2_s20;
  late_t                           late_s21;
  logic signed [      CHECK_W-1:0] remainder_s21;
  logic signed [OFFSET_WIDE_W-1:0] offset_s21;
  logic        [    DIVISOR_W-1:0] divisor2_s21;
  late_t                           late_s22;
  logic                            low_s22;
  logic                            high_s22;
  logic signed [OFFSET_WIDE_W-1:0] offset_s22;
  late_t                           late_s23;
  logic signed [OFFSET_WIDE_W-1:0] offset_s23;

  logic        [        OFS_W-1:0] minimum_offset_s4;
  logic                            write_next;
  logic        [       CHAN_W-1:0] write_chan_next;
  logic        [        OFS_W-1:0] write_data_next;
  logic                            write_keep_next;
  logic                            reject_limit_event;

  assign minimum_mode = capture_dark_cfg.cap_mode == CAP_DARK_MIN;

  // Classify samples against the prior
  assign sample_s0 = correct_dark_tap.valid && correct_dark_tap.kind == BEAT_SAMPLE;
  assign flagged_s0 = correct_dark_tap.flags.sat_in || correct_dark_tap.flags.stuck ||
      correct_dark_tap.flags.tag_err;
  assign error_s0 = (DIFF_W + 1)'(correct_dark_tap.diff);
  assign distance_s0 = $signed((DIFF_W + 1)'(capture_dark_cfg.dark_distance));
  assign threshold_s0 = $signed((DIFF_W + 1)'(capture_dark_cfg.leak_threshold));
  assign above_low_s0 = error_s0 + distance_s0;
  assign below_high_s0 = distance_s0 - error_s0;
  assign over_leak_s0 = threshold_s0 - error_s0;
  assign within_s0 = !above_low_s0[DIFF_W] && !below_high_s0[DIFF_W];
  assign shielded_s0 = correct_dark_tap.chan[LOCAL_W-1:0] < LOCAL_W'(REF_SHIELD_B + 1);
  assign include_s0 = !flagged_s0 && (minimum_mode || within_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dark_accum_valid <= 1'b0;
      outlier_s1 <= 1'b0;
    end else begin
      dark_accum_valid <= sample_s0 && capture_dark_frame;
      outlier_s1 <= sample_s0 && capture_dark_frame && !include_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_s0 && capture_dark_frame) begin
      dark_accum_chan <= correct_dark_tap.chan;
      dark_accum_include <= include_s0;
      dark_accum_reject <= !include_s0;
      dark_accum_value   <= ACC_SUM_W'(minimum_mode ? correct_dark_tap.x_sofs
                                                    : correct_dark_tap.diff);
    end
  end

  // Count shielded channels above the leakage threshold in each view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_seen <= '0;
    end else if (correct_dark_tap.valid && correct_dark_tap.kind == BEAT_HEADER) begin
      leak_seen <= '0;
    end else if (sample_s0 && shielded_s0 && over_leak_s0[DIFF_W]) begin
      leak_seen <= leak_seen + 1'b1;
    end
  end

  assign dark_capture_leak = leak_seen > capture_dark_cfg.leak_count;

  // Issue one channel per cycle, in mean mode only when the prior read is granted
  assign dark_table_prior_valid = pass_active && !minimum_mode;
  assign dark_table_prior_chan = pass_chan;
  assign pass_issue = pass_active && (minimum_mode || table_dark_prior_ready);
  assign dark_accum_pass_valid = pass_issue;
  assign dark_accum_pass_chan = pass_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      pass_chan   <= '0;
    end else if (capture_dark_pass_start) begin
      pass_active <= 1'b1;
      pass_chan   <= '0;
    end else if (pass_issue) begin
      pass_active <= pass_chan != CHAN_W'(NUM_CHAN - 1);
      pass_chan   <= pass_chan + 1'b1;
    end
  end

  // Stage 4: accumulator word and prior arrive together
  assign mean_valid_s4 = table_dark_prior_rsp_valid;
  assign min_valid_s4 = accum_dark_pass_valid && minimum_mode;
  assign divisor_s4 = capture_dark_cfg.cap_frames - FRAMES_W'(accum_dark_pass_count);
  assign keep_s4 = accum_dark_pass_count >= capture_dark_cfg.reject_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= mean_valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_valid_s4) begin
      tag_s5 <= '{
          chan: accum_dark_pass_chan,
          sum: SUM_W'(accum_dark_pass_sum),
          prior: table_dark_prior_rsp_offset,
          keep: keep_s4,
          divisor: divisor_s4
      };
    end
  end

  // Stage 5: reciprocal of N - k, which is at least N - 63 and never zero
  assign dark_recip_valid = valid_s5;
  assign dark_recip_operand = RECIP_IN_W'(tag_s5.divisor);
  assign dark_recip_tag = TAG_W'(tag_s5);

  // Stage 15: multiply the sum by the reciprocal mantissa
  assign tag_s15 = tag_t'(recip_dark_tag);

  vhc_mul2 #(
      .A_W     (SUM_W),
      .B_W     (RECIP_MANT_W),
      .A_SIGNED(1'b1)
  ) u_quotient_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_dark_valid),
      .a        (tag_s15.sum),
      .b        (recip_dark_mant),
      .out_valid(product_valid_s17),
      .product  (product_s17)
  );

  always_ff @(posedge clk) begin
    if (recip_dark_valid) begin
      tag_pipe[16] <= tag_s15;
      exp_pipe[16] <= recip_dark_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_s16) begin
      tag_pipe[17] <= tag_pipe[16];
      exp_pipe[17] <= exp_pipe[16];
    end
  end

  // Stage 17: twice the quotient, floor(S * M / 2^(23 + n))
  // Only the low bits are kept, because |S / (N - k)| stays below 2^17 for every channel whose
  // result is used.
  assign shift_s17 = 6'(SHIFT_BASE) + 6'(exp_pipe[17]);
  assign twice_s17 = QUOT_W'($signed(product_s17) >>> shift_s17);

  always_ff @(posedge clk) begin
    if (product_valid_s17) begin
      tag_s18   <= tag_pipe[17];
      twice_s18 <= twice_s17;
    end
  end

  // Stage 18: candidate quotient, rounded half up, floor((t + 1) / 2)
  assign round_s18 = (twice_s18 >>> 1) + QUOT_W'($signed({1'b0, twice_s18[0]}));

  always_ff @(posedge clk) begin
    if (stage_valid[18]) begin
      late_s19      <= '{chan: tag_s18.chan, prior: tag_s18.prior, keep: tag_s18.keep};
      quotient_s19  <= round_s18;
      numerator_s19 <= (CHECK_W'(tag_s18.sum) <<< 1) + $signed(CHECK_W'(tag_s18.divisor));
      divisor2_s19  <= {tag_s18.divisor, 1'b0};
    end
  end

  // Stage 19: remainder check product and prior plus candidate
  assign product_s19 = quotient_s19 * $signed({1'b0, divisor2_s19});

  always_ff @(posedge clk) begin
    if (stage_valid[19]) begin
      late_s20      <= late_s19;
      numerator_s20 <= numerator_s19;
      product_s20   <= product_s19;
      offset_s20    <= $signed(OFFSET_WIDE_W'(late_s19.prior)) + OFFSET_WIDE_W'(quotient_s19);
      divisor2_s20  <= divisor2_s19;
    end
  end

  // Stage 20: remainder of 2S + d against the candidate
  always_ff @(posedge clk) begin
    if (stage_valid[20]) begin
      late_s21      <= late_s20;
      remainder_s21 <= numerator_s20 - product_s20;
      offset_s21    <= offset_s20;
      divisor2_s21  <= divisor2_s20;
    end
  end

  // Stage 21: the candidate is off by at most one
  always_ff @(posedge clk) begin
    if (stage_valid[21]) begin
      late_s22   <= late_s21;
      low_s22    <= remainder_s21 < 0;
      high_s22   <= remainder_s21 >= $signed(CHECK_W'(divisor2_s21));
      offset_s22 <= offset_s21;
    end
  end

  // Stage 22: correct the candidate
  always_ff @(posedge clk) begin
    if (stage_valid[22]) begin
      late_s23 <= late_s22;
      if (low_s22) begin
        offset_s23 <= offset_s22 - OFFSET_WIDE_W'(1);
      end else if (high_s22) begin
        offset_s23 <= offset_s22 + OFFSET_WIDE_W'(1);
      end else begin
        offset_s23 <= offset_s22;
      end
    end
  end

  // Clamp the minimum to the offset range
  always_comb begin
    minimum_offset_s4 = OFS_W'(accum_dark_pass_sum);
    if (accum_dark_pass_sum < 0) begin
      minimum_offset_s4 = '0;
    end else if (accum_dark_pass_sum > ACC_SUM_W'(OFFSET_TOP)) begin
      minimum_offset_s4 = '1;
    end
  end

  // Stage 23: clamp the new offset, or keep the prior at the reject limit
  always_comb begin
    write_next = 1'b0;
    write_chan_next = late_s23.chan;
    write_data_next = OFS_W'(offset_s23);
    write_keep_next = 1'b0;
    if (min_valid_s4) begin
      write_next = 1'b1;
      write_chan_next = accum_dark_pass_chan;
      write_data_next = minimum_offset_s4;
    end else if (stage_valid[23]) begin
      write_next = 1'b1;
      if (late_s23.keep) begin
        write_data_next = late_s23.prior;
        write_keep_next = 1'b1;
      end else if (offset_s23 < 0) begin
        write_data_next = '0;
      end else if (offset_s23 > OFFSET_TOP) begin
        write_data_next = '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dark_table_wr_valid <= 1'b0;
      dark_capture_pass_done <= 1'b0;
      reject_limit_event <= 1'b0;
    end else begin
      dark_table_wr_valid <= write_next;
      dark_capture_pass_done <= write_next && write_chan_next == CHAN_W'(NUM_CHAN - 1);
      reject_limit_event <= write_next && write_keep_next;
    end
  end

  always_ff @(posedge clk) begin
    if (write_next) begin
      dark_table_wr_chan <= write_chan_next;
      dark_table_wr_data <= write_data_next;
    end
  end

  // Track valids after the multiplier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_s16 <= 1'b0;
      stage_valid     <= '0;
    end else begin
      stage_valid_s16 <= recip_dark_valid;
      stage_valid     <= {stage_valid[22:18], product_valid_s17};
    end
  end

  // Raise events
  always_comb begin
    dark_ctrl_events = '0;
    dark_ctrl_events.dark_outlier = outlier_s1;
    dark_ctrl_events.reject_limit = reject_limit_event;
  end

endmodule
