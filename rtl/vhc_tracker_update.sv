// Tracker slice update

module vhc_tracker_update
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic tracker_update_flush,

    // Walk context, fixed for a whole walk, and the set is unused in SE
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t               tracker_update_cfg,
    input logic               tracker_update_set,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SLICE_W-1:0] tracker_update_slice_a,
    input logic [SLICE_W-1:0] tracker_update_slice_b,
    input logic [SLICE_W-1:0] tracker_update_slice_inject,

    // Staged readings of one converter
    input logic                     tracker_update_valid,
    input logic        [CONV_W-1:0] tracker_update_conv,
    input logic                     tracker_update_enabled,
    input logic                     tracker_update_flagged,
    input logic signed [DIFF_W-1:0] tracker_update_shield_a,
    input logic signed [DIFF_W-1:0] tracker_update_shield_b,
    input logic signed [ OUT_W-1:0] tracker_update_inject,

    // Active slice word, two cycles after its readings
    input slice_word_t [NUM_SETS-1:0] table_update_word,

    // Word for the shadow bank
    output logic                       update_table_wr_valid,
    output logic        [  CONV_W-1:0] update_table_wr_conv,
    output slice_word_t [NUM_SETS-1:0] update_table_wr_word,
    output logic                       update_tracker_skip
);

  // Stages: g2 receives the staged readings, g3 feeds the multiplier, g4 receives the slice
  // word, g5 has the product and g8 drives the write.
  localparam int unsigned ERROR_W = DIFF_W + 1;
  localparam int unsigned DELTA_W = OUT_W + 1;
  localparam int unsigned FACTOR_W = CODE_W + 1;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned RECIP_FRAC = 47;
  localparam int unsigned PRODUCT_W = FACTOR_W + RECIP_W;
  localparam int unsigned GAIN_SHIFT = RECIP_FRAC - SGAIN_FRAC;
  localparam int unsigned SHIFTED_W = PRODUCT_W - GAIN_SHIFT;
  localparam int unsigned OFS_STEP_W = SOFS_W + 1;
  localparam int unsigned OFS_SUM_W = SOFS_W + 2;
  localparam int unsigned GAIN_STEP_W = SGAIN_W + 1;
  localparam int unsigned GAIN_SUM_W = SGAIN_W + 2;

  // Split the recip operand in two 16-bit halves, so each partial product is a 21x16 multiply
  localparam int unsigned MUL_PARTS = 2;

  localparam logic signed [OFS_SUM_W-1:0] OFS_HIGH = OFS_SUM_W'((1 << (SOFS_W - 1)) - 1);
  localparam logic signed [OFS_SUM_W-1:0] OFS_LOW = -OFS_SUM_W'(1 << (SOFS_W - 1));

  logic                          valid_g3;
  logic                          valid_g4;
  logic                          valid_g5;
  logic                          valid_g6;
  logic                          valid_g7;

  logic        [     CONV_W-1:0] conv_g3;
  logic        [     CONV_W-1:0] conv_g4;
  logic        [     CONV_W-1:0] conv_g5;
  logic        [     CONV_W-1:0] conv_g6;
  logic        [     CONV_W-1:0] conv_g7;
  logic                          exclude_g3;
  logic                          exclude_g4;
  logic signed [     DIFF_W-1:0] shield_a_g3;
  logic signed [     DIFF_W-1:0] shield_a_g4;
  logic signed [     DIFF_W-1:0] shield_b_g3;
  logic signed [     DIFF_W-1:0] shield_b_g4;

  logic signed [    DELTA_W-1:0] delta_g2;
  logic signed [    DELTA_W-1:0] delta_g3;
  logic signed [    DELTA_W-1:0] inject_limit;
  logic                          inject_out_g4;

  logic                          product_valid_g5;
  // The arithmetic shift drops the product bits below the slice gain LSB
  // verilator lint_off UNUSEDSIGNAL
  logic        [  PRODUCT_W-1:0] product_g5;
  // verilator lint_on UNUSEDSIGNAL

  logic                          set_index;
  slice_word_t                   own_word_g4;
  logic signed [    ERROR_W-1:0] error_a_g5;
  logic signed [    ERROR_W-1:0] error_b_g5;
  logic signed [    ERROR_W-1:0] offset_limit;
  logic                          exclude_g5;
  slice_word_t [   NUM_SETS-1:0] word_g5;

  logic                          skip_g6;
  logic signed [ OFS_STEP_W-1:0] ofs_step_a_g6;
  logic signed [ OFS_STEP_W-1:0] ofs_step_b_g6;
  logic signed [GAIN_STEP_W-1:0] gain_step_g6;
  slice_word_t [   NUM_SETS-1:0] word_g6;
  slice_word_t                   own_word_g6;

  logic                          skip_g7;
  logic signed [  OFS_SUM_W-1:0] ofs_sum_a_g7;
  logic signed [  OFS_SUM_W-1:0] ofs_sum_b_g7;
  logic signed [ GAIN_SUM_W-1:0] gain_sum_g7      [NUM_SETS];
  slice_word_t [   NUM_SETS-1:0] word_g7;
  slice_word_t [   NUM_SETS-1:0] word_next_g7;

  // Scale a shielded error and clamp it to the offset step
  function automatic logic signed [OFS_STEP_W-1:0] offset_step(
      input logic signed [ERROR_W-1:0] error, input logic [3:0] shift,
      input logic [SOFS_W-1:0] limit);
    logic signed [ERROR_W-1:0] scaled;
    logic signed [ERROR_W-1:0] bound;
    scaled = error >>> shift;
    bound  = $signed(ERROR_W'(limit));
    if (scaled > bound) begin
      scaled = bound;
    end else if (scaled < -bound) begin
      scaled = -bound;
    end
    return OFS_STEP_W'(scaled);
  endfunction

  // Scale the injection product and clamp it to the gain step
  function automatic logic signed [GAIN_STEP_W-1:0] gain_step(
      input logic signed [SHIFTED_W-1:0] shifted, input logic [3:0] shift,
      input logic [SGAIN_W-1:0] limit);
    logic signed [SHIFTED_W-1:0] scaled;
    logic signed [SHIFTED_W-1:0] bound;
    scaled = shifted >>> shift;
    bound  = $signed(SHIFTED_W'(limit));
    if (scaled > bound) begin
      scaled = bound;
    end else if (scaled < -bound) begin
      scaled = -bound;
    end
    return GAIN_STEP_W'(scaled);
  endfunction

  // Saturate an offset sum to the stored width
  function automatic logic signed [SOFS_W-1:0] offset_saturate(
      input logic signed [OFS_SUM_W-1:0] sum);
    if (sum > OFS_HIGH) begin
      return OFS_HIGH[SOFS_W-1:0];
    end else if (sum < OFS_LOW) begin
      return OFS_LOW[SOFS_W-1:0];
    end
    return sum[SOFS_W-1:0];
  endfunction

  // Raise a gain sum to the minimum, then lower it to the maximum
  function automatic logic [SGAIN_W-1:0] gain_clamp(input logic signed [GAIN_SUM_W-1:0] sum,
                                                    input logic [SGAIN_W-1:0] low,
                                                    input logic [SGAIN_W-1:0] high);
    logic signed [GAIN_SUM_W-1:0] raised;
    raised = sum;
    if (raised < $signed(GAIN_SUM_W'(low))) begin
      raised = $signed(GAIN_SUM_W'(low));
    end
    if (raised > $signed(GAIN_SUM_W'(high))) begin
      raised = $signed(GAIN_SUM_W'(high));
    end
    return raised[SGAIN_W-1:0];
  endfunction

  // Advance valids, cleared by an aborted walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_g3 <= 1'b0;
      valid_g4 <= 1'b0;
      valid_g5 <= 1'b0;
      valid_g6 <= 1'b0;
      valid_g7 <= 1'b0;
      update_table_wr_valid <= 1'b0;
    end else if (tracker_update_flush) begin
      valid_g3 <= 1'b0;
      valid_g4 <= 1'b0;
      valid_g5 <= 1'b0;
      valid_g6 <= 1'b0;
      valid_g7 <= 1'b0;
      update_table_wr_valid <= 1'b0;
    end else begin
      valid_g3 <= tracker_update_valid;
      valid_g4 <= valid_g3;
      valid_g5 <= valid_g4;
      valid_g6 <= valid_g5;
      valid_g7 <= valid_g6;
      update_table_wr_valid <= valid_g7;
    end
  end

  // Form the injection error
  assign delta_g2 = $signed(
      DELTA_W'(tracker_update_cfg.trk_inj_target)
  ) - DELTA_W'(tracker_update_inject);

  always_ff @(posedge clk) begin
    if (tracker_update_valid) begin
      conv_g3     <= tracker_update_conv;
      exclude_g3  <= tracker_update_flagged || !tracker_update_enabled;
      shield_a_g3 <= tracker_update_shield_a;
      shield_b_g3 <= tracker_update_shield_b;
      delta_g3    <= delta_g2;
    end
  end

  // Multiply the injection error by the target reciprocal
  // An error beyond the injection limit skips the converter, so only the low bits of an
  // error inside the limit reach the multiplier.
  vhc_mul2 #(
      .A_W     (FACTOR_W),
      .B_W     (RECIP_W),
      .A_SIGNED(1'b1),
      .PARTS   (MUL_PARTS)
  ) u_inject_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_g3),
      .a        (delta_g3[FACTOR_W-1:0]),
      .b        (tracker_update_cfg.trk_inj_recip),
      .out_valid(product_valid_g5),
      .product  (product_g5)
  );

  // Test the injection limit
  assign inject_limit = $signed(DELTA_W'(tracker_update_cfg.trk_inj_limit));

  always_ff @(posedge clk) begin
    if (valid_g3) begin
      conv_g4       <= conv_g3;
      exclude_g4    <= exclude_g3;
      shield_a_g4   <= shield_a_g3;
      shield_b_g4   <= shield_b_g3;
      inject_out_g4 <= (delta_g3 > inject_limit) || (delta_g3 < -inject_limit);
    end
  end

  // Pick the own set of the view
  if (NUM_SETS > 1) begin : g_set_select
    assign set_index = tracker_update_set;
  end else begin : g_set_single
    assign set_index = 1'b0;
  end

  assign own_word_g4 = table_update_word[set_index];

  // Form the shielded errors against the active offsets
  always_ff @(posedge clk) begin
    if (valid_g4) begin
      conv_g5    <= conv_g4;
      exclude_g5 <= exclude_g4 || inject_out_g4;
      error_a_g5 <= ERROR_W'(shield_a_g4) - ERROR_W'(own_word_g4[tracker_update_slice_a].offset);
      error_b_g5 <= ERROR_W'(shield_b_g4) - ERROR_W'(own_word_g4[tracker_update_slice_b].offset);
      word_g5    <= table_update_word;
    end
  end

  // Test the offset limit and form the steps
  assign offset_limit = $signed(ERROR_W'(tracker_update_cfg.trk_ofs_limit));

  always_ff @(posedge clk) begin
    if (valid_g5) begin
      conv_g6 <= conv_g5;
      skip_g6 <= exclude_g5
          || (error_a_g5 > offset_limit) || (error_a_g5 < -offset_limit)
          || (error_b_g5 > offset_limit) || (error_b_g5 < -offset_limit);
      ofs_step_a_g6 <= offset_step(
          error_a_g5, tracker_update_cfg.trk_shift, tracker_update_cfg.trk_ofs_step
      );
      ofs_step_b_g6 <= offset_step(
          error_b_g5, tracker_update_cfg.trk_shift, tracker_update_cfg.trk_ofs_step
      );
      word_g6 <= word_g5;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_g5) begin
      gain_step_g6 <= gain_step(
          $signed(
              product_g5[PRODUCT_W-1:GAIN_SHIFT]
          ),
          tracker_update_cfg.trk_shift,
          tracker_update_cfg.trk_gain_step
      );
    end
  end

  // Add the steps
  assign own_word_g6 = word_g6[set_index];

  always_ff @(posedge clk) begin
    if (valid_g6) begin
      conv_g7 <= conv_g6;
      skip_g7 <= skip_g6;
      ofs_sum_a_g7 <= OFS_SUM_W'(own_word_g6[tracker_update_slice_a].offset)
          + OFS_SUM_W'(ofs_step_a_g6);
      ofs_sum_b_g7 <= OFS_SUM_W'(own_word_g6[tracker_update_slice_b].offset)
          + OFS_SUM_W'(ofs_step_b_g6);
      for (int set = 0; set < NUM_SETS; set++) begin
        gain_sum_g7[set] <= $signed(GAIN_SUM_W'(word_g6[set][tracker_update_slice_inject].gain)) +
            GAIN_SUM_W'(gain_step_g6);
      end
      word_g7 <= word_g6;
    end
  end

  // Saturate, clamp and replace the three entries
  always_comb begin
    word_next_g7 = word_g7;
    if (!skip_g7) begin
      word_next_g7[set_index][tracker_update_slice_a].offset = offset_saturate(ofs_sum_a_g7);
      word_next_g7[set_index][tracker_update_slice_b].offset = offset_saturate(ofs_sum_b_g7);
      for (int set = 0; set < NUM_SETS; set++) begin
        word_next_g7[set][tracker_update_slice_inject].gain = gain_clamp(
            gain_sum_g7[set], tracker_update_cfg.trk_gain_min, tracker_update_cfg.trk_gain_max);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_g7) begin
      update_table_wr_conv <= conv_g7;
      update_table_wr_word <= word_next_g7;
      update_tracker_skip  <= skip_g7;
    end
  end

endmodule
