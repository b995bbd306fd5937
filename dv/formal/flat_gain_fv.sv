// Flat gain clamp and classification proof

module flat_gain_fv
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs of the flat capture
    input cfg_t                           cfg,
    input tap_t                           tap,
    input logic                           frame,
    input logic                           pass_start,
    input logic                           accum_valid,
    input logic        [      CHAN_W-1:0] accum_chan,
    input logic signed [   ACC_SUM_W-1:0] accum_sum,
    input logic                           accum_sticky,
    input logic        [RECIP_MANT_W-1:0] recip_mant,
    input logic        [ RECIP_EXP_W-1:0] recip_exp,

    // Choice of the tracked channel
    input logic pick
);

  localparam int unsigned NUM_CONV = 2;
  localparam int unsigned TAG_W = CHAN_W + 1;
  localparam int unsigned LIMIT_W = FRAMES_W + CODE_W;
  localparam int unsigned LATENCY = 16;
  localparam int unsigned COUNT_W = 5;
  localparam logic signed [ACC_SUM_W-1:0] SUM_MAX = {1'b0, {(ACC_SUM_W - 1) {1'b1}}};

  logic                         recip_in_valid;
  logic        [RECIP_IN_W-1:0] recip_operand;
  logic        [     TAG_W-1:0] recip_in_tag;
  logic        [ RECIP_LAT-1:0] recip_valid_line;
  logic        [     TAG_W-1:0] recip_tag_line   [RECIP_LAT];
  logic                         recip_out_valid;
  logic        [     TAG_W-1:0] recip_out_tag;

  logic                         write_valid;
  logic        [    CHAN_W-1:0] write_chan;
  flat_entry_t                  write_data;

  logic        [   LIMIT_W-1:0] low_limit;
  logic        [   LIMIT_W-1:0] low_limit_before;
  logic        [    GAIN_W-1:0] gain_min_before;
  logic        [    GAIN_W-1:0] gain_max_before;
  logic                         tracking;
  logic        [   COUNT_W-1:0] countdown;
  logic        [    CHAN_W-1:0] token_chan;
  logic                         token_low;
  logic                         token_sticky;
  logic                         token_take;
  logic                         sum_low;
  logic                         started;
  logic                         pass_seen;
  logic                         pass_seen_before;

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
      .flat_recip_valid       (recip_in_valid),
      .flat_recip_operand     (recip_operand),
      .flat_recip_tag         (recip_in_tag),
      .recip_flat_valid       (recip_out_valid),
      .recip_flat_mant        (recip_mant),
      .recip_flat_exp         (recip_exp),
      .recip_flat_tag         (recip_out_tag),
      .flat_table_wr_valid    (write_valid),
      .flat_table_wr_chan     (write_chan),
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

  // Stand in for the reciprocal: its valid and tag arrive RECIP_LAT cycles later, its result is free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid_line <= '0;
    end else begin
      recip_valid_line <= {recip_valid_line[RECIP_LAT-2:0], recip_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    recip_tag_line[0] <= recip_in_tag;
    for (int stage = 1; stage < RECIP_LAT; stage++) begin
      recip_tag_line[stage] <= recip_tag_line[stage-1];
    end
  end

  assign recip_out_valid = recip_valid_line[RECIP_LAT-1];
  assign recip_out_tag   = recip_tag_line[RECIP_LAT-1];

  // Form N * FLAT_MIN at the pass start, as the specification defines the low test
  always_ff @(posedge clk) begin
    if (pass_start) begin
      low_limit <= LIMIT_W'(cfg.cap_frames) * LIMIT_W'(cfg.flat_min);
    end
  end

  // Read no sum before the first pass start after reset, because the limit is formed there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen <= 1'b0;
      pass_seen_before <= 1'b0;
    end else begin
      pass_seen <= pass_seen || pass_start;
      pass_seen_before <= pass_seen;
    end
  end

  always @(*) begin
    assume (!accum_valid || pass_seen);
  end

  always @(*) begin
    if (rst_n && pass_seen) begin
      assert (low_limit == u_dut.low_limit);
    end
  end

  // Remember the clamp and the limit of the last cycle
  always_ff @(posedge clk) begin
    low_limit_before <= low_limit;
    gain_min_before  <= cfg.gain_min;
    gain_max_before  <= cfg.gain_max;
  end

  assign sum_low = accum_sum <= $signed({1'b0, low_limit});

  // Track one channel of the pass from its sum to its table write
  assign token_take = pick && accum_valid && !tracking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking  <= 1'b0;
      countdown <= '0;
    end else if (token_take) begin
      tracking  <= 1'b1;
      countdown <= COUNT_W'(LATENCY - 1);
    end else if (tracking) begin
      tracking  <= countdown != '0;
      countdown <= countdown - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (token_take) begin
      token_chan   <= accum_chan;
      token_low    <= sum_low;
      token_sticky <= accum_sticky || (accum_sum == SUM_MAX);
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      // Write a gain inside the clamp, or mark the channel bad
      assert (!write_valid || write_data.bad ||
              ((write_data.gain >= gain_min_before) && (write_data.gain <= gain_max_before)));

      // Give the reciprocal only a sum above N * FLAT_MIN
      assert (!recip_in_valid || ($signed(recip_operand) > $signed({1'b0, low_limit_before})));

      // Hold the countdown to the latency
      assert (!tracking || (countdown <= COUNT_W'(LATENCY - 1)));

      // Write the tracked channel once, bad when its sum is low, saturated or saw a flagged sample
      if (tracking && (countdown == '0)) begin
        assert (write_valid && (write_chan == token_chan));
        assert (!token_low || (write_data.bad && (write_data.gain == gain_max_before)));
        assert (!token_sticky || write_data.bad);
      end
    end
  end

  // Send the tracked channel to the reciprocal exactly when its sum is not low
  always @(*) begin
    if (rst_n && started && tracking && (countdown == COUNT_W'(LATENCY - 1))) begin
      assert (recip_in_valid == !token_low);
      assert (token_low || (recip_in_tag == {token_chan, token_sticky}));
    end
  end

endmodule
