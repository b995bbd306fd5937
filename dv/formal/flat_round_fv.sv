// Flat gain rounding and clamp proof

module flat_round_fv
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs of the flat capture, the reciprocal's outputs included
    input cfg_t                           cfg,
    input tap_t                           tap,
    input logic                           frame,
    input logic                           pass_start,
    input logic                           accum_valid,
    input logic        [      CHAN_W-1:0] accum_chan,
    input logic signed [   ACC_SUM_W-1:0] accum_sum,
    input logic                           accum_sticky,
    input logic                           recip_valid,
    input logic        [RECIP_MANT_W-1:0] recip_mant,
    input logic        [ RECIP_EXP_W-1:0] recip_exp,
    input logic        [        CHAN_W:0] recip_tag
);

  localparam int unsigned NUM_CONV = 2;
  localparam int unsigned TAG_W = CHAN_W + 1;
  localparam int unsigned LIMIT_W = FRAMES_W + CODE_W;
  localparam int unsigned PRODUCT_W = LIMIT_W + RECIP_MANT_W;

  logic                          write_valid;
  flat_entry_t                   write_data;

  logic        [     GAIN_W-1:0] gain_min_before;
  logic        [     GAIN_W-1:0] gain_max_before;
  logic        [  PRODUCT_W-1:0] product_s18;
  logic        [  PRODUCT_W-1:0] product_s19;
  logic        [  PRODUCT_W-1:0] product_s20;
  logic        [RECIP_EXP_W-1:0] exp_s18;
  logic        [RECIP_EXP_W-1:0] exp_s19;
  logic        [RECIP_EXP_W-1:0] exp_s20;
  logic                          plain_s18;
  logic                          plain_s19;
  logic                          plain_s20;
  logic        [           63:0] rounded;
  logic        [           63:0] expected_g0;
  logic                          expected_bad;
  logic        [     GAIN_W-1:0] expected_gain;
  logic                          started;

  vhc_flat_capture #(
      .NUM_CONV(NUM_CONV),
      .TAG_W   (TAG_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .capture_flat_cfg       (cfg),
      .correct_flat_tap       (tap),
      .capture_flat_frame     (frame),
      .flat_accum_valid       (),
      .flat_accum_chan        (),
      .flat_accum_sticky      (),
      .flat_accum_value       (),
      .capture_flat_pass_start(pass_start),
      .flat_capture_pass_done (),
      .flat_accum_pass_valid  (),
      .flat_accum_pass_chan   (),
      .accum_flat_pass_valid  (accum_valid),
      .accum_flat_pass_chan   (accum_chan),
      .accum_flat_pass_sum    (accum_sum),
      .accum_flat_pass_sticky (accum_sticky),
      .flat_recip_valid       (),
      .flat_recip_operand     (),
      .flat_recip_tag         (),
      .recip_flat_valid       (recip_valid),
      .recip_flat_mant        (recip_mant),
      .recip_flat_exp         (recip_exp),
      .recip_flat_tag         (recip_tag),
      .flat_table_wr_valid    (write_valid),
      .flat_table_wr_chan     (),
      .flat_table_wr_data     (write_data),
      .flat_ctrl_events       ()
  );

  // Start from reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Remember the clamp of the last cycle
  always_ff @(posedge clk) begin
    gain_min_before <= cfg.gain_min;
    gain_max_before <= cfg.gain_max;
  end

  // Carry the product T * N * M and the exponent of each entry beside the gain stages
  always_ff @(posedge clk) begin
    if (u_dut.entry_valid[17]) begin
      product_s18 <= u_dut.product_s17;
      exp_s18 <= u_dut.exp_pipe[17];
      plain_s18 <= !u_dut.entry_pipe[17].low && !u_dut.entry_pipe[17].sticky;
    end
    if (u_dut.valid_s18) begin
      product_s19 <= product_s18;
      exp_s19 <= exp_s18;
      plain_s19 <= plain_s18;
    end
    if (u_dut.valid_s19) begin
      product_s20 <= product_s19;
      exp_s20 <= exp_s19;
      plain_s20 <= plain_s19;
    end
  end

  // Form G0 = floor((T * N * M + 2^(1 + n)) / 2^(2 + n)), then clamp and classify it
  assign rounded = 64'(product_s20) + (64'd1 << (exp_s20 + 1));
  assign expected_g0 = rounded >> (exp_s20 + 2);

  always @(*) begin
    expected_bad = (expected_g0 < 64'(gain_min_before)) || (expected_g0 > 64'(gain_max_before));
    if (expected_g0 > 64'(gain_max_before)) begin
      expected_gain = gain_max_before;
    end else if (expected_g0 < 64'(gain_min_before)) begin
      expected_gain = gain_min_before;
    end else begin
      expected_gain = GAIN_W'(expected_g0);
    end
  end

  // Write the clamped G0 of a channel that is neither low nor flagged, bad when it was clamped
  always @(*) begin
    if (rst_n && started && write_valid && plain_s20) begin
      assert (write_data.bad == expected_bad);
      assert (write_data.gain == expected_gain);
    end
  end

endmodule
