// Photon-counting matrix checker

module vhc_pcd_matrix_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned LATENCY = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             stencil_matrix_valid,
    input pcd_stencil_item_t                stencil_matrix_item,
    input pcd_coef_set_t     [PCD_SETS-1:0] table_matrix_coefs,
    input logic                             matrix_egress_valid,
    input pcd_out_item_t                    matrix_egress_item,
    input logic                             matrix_ctrl_event_clipped
);

  localparam longint Y_MAX = (64'sd1 <<< (PCD_Y_W - 1)) - 1;
  localparam longint Y_MIN = -(64'sd1 <<< (PCD_Y_W - 1));
  localparam longint ROUND_HALF = 64'sd1 <<< (PCD_Y_SHIFT - 1);
  localparam int unsigned TOTAL_W = 32;

  // Expected output of one item
  typedef struct packed {
    pcd_context_t              view;
    logic [PCD_FLAGS_W-1:0]    flags;
    logic [PCD_COUNT_W-1:0]    raw_count;
    logic [PCD_IN_W-1:0]       data;
    pcd_y_t                    y;
    logic                      clipped;
    logic [PCD_THRESHOLDS-1:0] clip_high;
    logic [PCD_THRESHOLDS-1:0] clip_low;
  } expected_t;

  // Evaluate the matrix step of the specification
  function automatic expected_t expect_item(pcd_stencil_item_t item,
                                            pcd_coef_set_t [PCD_SETS-1:0] coef_sets);
    expected_t     result;
    pcd_coef_set_t coefs;
    pcd_cp_t       counts;
    pcd_sum_t      sums;
    longint        total;
    longint        value;

    result                         = '0;
    result.view                    = item.view;
    result.flags                   = item.flags;
    result.raw_count               = item.raw_count;
    result.data                    = item.data;
    result.flags[PCD_FLAG_CLIPPED] = 1'b0;
    if (item.view.kind != PCD_KIND_PIXEL) begin
      return result;
    end

    // M = I and K = 0 for a view without calibration
    coefs = coef_sets[item.view.set];
    if (item.view.no_cal) begin
      coefs = '0;
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        coefs.m[b][b] = 16'sh4000;
      end
    end

    counts = item.cp;
    sums   = item.sum;
    for (int b = 0; b < PCD_THRESHOLDS; b++) begin
      total = 0;
      for (int i = 0; i < PCD_THRESHOLDS; i++) begin
        total += longint'(coefs.m[b][i]) * longint'(counts[i]);
        total -= longint'(coefs.k[b][i]) * longint'(sums[i]);
      end
      value = (total + ROUND_HALF) >>> PCD_Y_SHIFT;
      if (value > Y_MAX) begin
        value = Y_MAX;
        result.clip_high[b] = 1'b1;
      end else if (value < Y_MIN) begin
        value = Y_MIN;
        result.clip_low[b] = 1'b1;
      end
      result.y[b] = value[PCD_Y_W-1:0];
    end
    result.clipped = (result.clip_high != '0) || (result.clip_low != '0);
    result.flags[PCD_FLAG_CLIPPED] = result.clipped;
    return result;
  endfunction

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

  assign checks_off = !rst_n || !reset_seen;

  logic                    valid_history [LATENCY];
  expected_t               expect_history[LATENCY];
  expected_t               expected_out;
  logic                    pixel_out;
  logic      [TOTAL_W-1:0] items_in;
  logic      [TOTAL_W-1:0] items_out;

  // Delay the expected result by the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        valid_history[stage] <= 1'b0;
      end
    end else begin
      valid_history[0] <= stencil_matrix_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        valid_history[stage] <= valid_history[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_history[0] <= expect_item(stencil_matrix_item, table_matrix_coefs);
    for (int stage = 1; stage < LATENCY; stage++) begin
      expect_history[stage] <= expect_history[stage-1];
    end
  end

  assign expected_out = expect_history[LATENCY-1];
  assign pixel_out = matrix_egress_valid && (matrix_egress_item.view.kind == PCD_KIND_PIXEL);

  // Count items in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_in <= '0;
    end else if (stencil_matrix_valid) begin
      items_in <= items_in + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_out <= '0;
    end else if (matrix_egress_valid) begin
      items_out <= items_out + 1'b1;
    end
  end

  // Control known out of reset
  input_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(stencil_matrix_valid));

  output_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(matrix_egress_valid));

  event_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(matrix_ctrl_event_clipped));

  output_item_known :
  assert property (@(posedge clk) disable iff (checks_off) matrix_egress_valid |-> !$isunknown(
      {matrix_egress_item.view, matrix_egress_item.flags}
  ));

  // Items leave once each after the fixed latency
  output_after_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_egress_valid == valid_history[LATENCY-1]);

  items_balanced :
  assert property (@(posedge clk) disable iff (checks_off) items_in - items_out <= LATENCY);

  // Every field matches the specification's arithmetic
  output_context_matches :
  assert property (@(posedge clk) disable iff (checks_off) matrix_egress_valid |->
      matrix_egress_item.view == expected_out.view
      && matrix_egress_item.raw_count == expected_out.raw_count
      && matrix_egress_item.data == expected_out.data);

  output_flags_match :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_out |-> matrix_egress_item.flags == expected_out.flags);

  output_counts_match :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_out |-> matrix_egress_item.y == expected_out.y);

  non_pixel_without_clip :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_egress_valid && !pixel_out |-> !matrix_egress_item.flags[PCD_FLAG_CLIPPED]);

  // One clip event per clipped pixel
  clip_event_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_ctrl_event_clipped == (pixel_out && expected_out.clipped));

  // Cover saturation, identity and both sets
  clip_high :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_out && expected_out.clip_high != '0);

  clip_low :
  cover property (@(posedge clk) disable iff (checks_off) pixel_out && expected_out.clip_low != '0);

  clip_both_ways :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_out && expected_out.clip_high != '0 && expected_out.clip_low != '0);

  pixel_without_calibration :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_out && matrix_egress_item.view.no_cal);

  pixel_of_set_0 :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_out && !matrix_egress_item.view.no_cal && !matrix_egress_item.view.set);

  pixel_of_set_1 :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_out && !matrix_egress_item.view.no_cal && matrix_egress_item.view.set);

endmodule
