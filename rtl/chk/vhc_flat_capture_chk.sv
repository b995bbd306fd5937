// Flat capture checker

module vhc_flat_capture_chk
  import vhc_pkg::*;
#(
    parameter  int unsigned TAG_W     = 16,
    localparam int unsigned LIMIT_W   = FRAMES_W + CODE_W,
    localparam int unsigned PRODUCT_W = LIMIT_W + RECIP_MANT_W
) (
    input logic                          clk,
    input logic                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t                          capture_flat_cfg,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    input tap_t                          correct_flat_tap,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          capture_flat_frame,
    input logic                          flat_accum_valid,
    input logic                          capture_flat_pass_start,
    input logic                          accum_flat_pass_valid,
    input logic        [     CHAN_W-1:0] accum_flat_pass_chan,
    input logic signed [  ACC_SUM_W-1:0] accum_flat_pass_sum,
    input logic                          accum_flat_pass_sticky,
    input logic                          flat_recip_valid,
    input logic        [ RECIP_IN_W-1:0] flat_recip_operand,
    input logic        [      TAG_W-1:0] flat_recip_tag,
    input logic                          flat_table_wr_valid,
    input logic        [     CHAN_W-1:0] flat_table_wr_chan,
    input flat_entry_t                   flat_table_wr_data,
    input logic                          entry_valid_s17,
    input logic                          plain_s17,
    input logic        [  PRODUCT_W-1:0] product_s17,
    input logic        [RECIP_EXP_W-1:0] exp_s17,
    input logic                          valid_s18,
    input logic                          valid_s19
);

  localparam int unsigned LATENCY = 16;
  localparam logic signed [ACC_SUM_W-1:0] SUM_MAX = {1'b0, {(ACC_SUM_W - 1) {1'b1}}};

  typedef struct packed {
    logic              valid;
    logic              low;
    logic              sticky;
    logic [CHAN_W-1:0] chan;
  } channel_note_t;

  logic                            reset_armed;
  logic                            reset_seen;
  logic                            checks_off;
  logic          [    LIMIT_W-1:0] low_limit;
  logic          [    LIMIT_W-1:0] low_limit_before;
  logic          [     GAIN_W-1:0] gain_min_before;
  logic          [     GAIN_W-1:0] gain_max_before;
  channel_note_t                   channel_note;
  channel_note_t                   channel_line     [LATENCY];
  channel_note_t                   recip_note;
  channel_note_t                   write_note;
  logic          [  PRODUCT_W-1:0] product_s18;
  logic          [  PRODUCT_W-1:0] product_s19;
  logic          [  PRODUCT_W-1:0] product_s20;
  logic          [RECIP_EXP_W-1:0] exp_s18;
  logic          [RECIP_EXP_W-1:0] exp_s19;
  logic          [RECIP_EXP_W-1:0] exp_s20;
  logic                            plain_s18;
  logic                            plain_s19;
  logic                            plain_s20;
  logic          [           63:0] rounded;
  logic          [           63:0] expected_g0;
  logic                            expected_bad;
  logic          [     GAIN_W-1:0] expected_gain;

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

  // Form N * FLAT_MIN at the pass start
  always_ff @(posedge clk) begin
    if (capture_flat_pass_start) begin
      low_limit <= LIMIT_W'(capture_flat_cfg.cap_frames) * LIMIT_W'(capture_flat_cfg.flat_min);
    end
    low_limit_before <= low_limit;
    gain_min_before  <= capture_flat_cfg.gain_min;
    gain_max_before  <= capture_flat_cfg.gain_max;
  end

  // Classify each channel from its sum and follow it to its table write
  assign channel_note.valid = accum_flat_pass_valid;
  assign channel_note.low = accum_flat_pass_sum <= $signed({1'b0, low_limit});
  assign channel_note.sticky = accum_flat_pass_sticky || (accum_flat_pass_sum == SUM_MAX);
  assign channel_note.chan = accum_flat_pass_chan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        channel_line[stage] <= '0;
      end
    end else begin
      channel_line[0] <= channel_note;
      for (int stage = 1; stage < LATENCY; stage++) begin
        channel_line[stage] <= channel_line[stage-1];
      end
    end
  end

  assign recip_note = channel_line[0];
  assign write_note = channel_line[LATENCY-1];

  // Carry the product T * N * M and the exponent of each entry beside the gain stages
  always_ff @(posedge clk) begin
    if (entry_valid_s17) begin
      product_s18 <= product_s17;
      exp_s18 <= exp_s17;
      plain_s18 <= plain_s17;
    end
    if (valid_s18) begin
      product_s19 <= product_s18;
      exp_s19 <= exp_s18;
      plain_s19 <= plain_s18;
    end
    if (valid_s19) begin
      product_s20 <= product_s19;
      exp_s20 <= exp_s19;
      plain_s20 <= plain_s19;
    end
  end

  // Form G0 = floor((T * N * M + 2^(1 + n)) / 2^(2 + n)), then clamp and classify it
  assign rounded = 64'(product_s20) + (64'd1 << (exp_s20 + 1));
  assign expected_g0 = rounded >> (exp_s20 + 2);

  always_comb begin
    expected_bad = (expected_g0 < 64'(gain_min_before)) || (expected_g0 > 64'(gain_max_before));
    if (expected_g0 > 64'(gain_max_before)) begin
      expected_gain = gain_max_before;
    end else if (expected_g0 < 64'(gain_min_before)) begin
      expected_gain = gain_min_before;
    end else begin
      expected_gain = GAIN_W'(expected_g0);
    end
  end

  // A channel that is neither low nor flagged gets its clamped G0, bad when it was clamped
  gain_rounded_and_clamped :
  assert property (@(posedge clk) disable iff (checks_off)
      flat_table_wr_valid && plain_s20 |->
      (flat_table_wr_data.bad == expected_bad) && (flat_table_wr_data.gain == expected_gain));

  // Every written gain lies inside the clamp or its channel is bad
  // Request one accumulator update for each sample of a frame, so no sample counts twice
  accum_request_per_sample :
  assert property (@(posedge clk) disable iff (checks_off) flat_accum_valid == $past(
      correct_flat_tap.valid && (correct_flat_tap.kind == BEAT_SAMPLE) && capture_flat_frame
  ));

  gain_in_clamp_or_bad :
  assert property (@(posedge clk) disable iff (checks_off)
      flat_table_wr_valid |-> flat_table_wr_data.bad ||
      ((flat_table_wr_data.gain >= gain_min_before) && (flat_table_wr_data.gain <= gain_max_before)));

  // The reciprocal gets exactly the sums above N * FLAT_MIN
  recip_above_low :
  assert property (@(posedge clk) disable iff (checks_off) flat_recip_valid |-> $signed(
      flat_recip_operand
  ) > $signed(
      {1'b0, low_limit_before}
  ));

  recip_gets_channel :
  assert property (@(posedge clk) disable iff (checks_off)
      recip_note.valid |-> (flat_recip_valid == !recip_note.low) &&
      (recip_note.low || (flat_recip_tag == {recip_note.chan, recip_note.sticky})));

  // Each channel is written once, bad when its sum is low, saturated or saw a flagged sample
  write_per_channel :
  assert property (@(posedge clk) disable iff (checks_off) flat_table_wr_valid == write_note.valid);

  write_classified :
  assert property (@(posedge clk) disable iff (checks_off)
      write_note.valid |-> (flat_table_wr_chan == write_note.chan) &&
      (!write_note.low || (flat_table_wr_data.bad && (flat_table_wr_data.gain == gain_max_before))) &&
      (!write_note.sticky || flat_table_wr_data.bad));

endmodule
