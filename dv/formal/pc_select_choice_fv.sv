// Compressor option choice proof

module pc_select_choice_fv
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free items from the predictor, in view order
    input logic           item_valid,
    input pc_resid_item_t item
);

  localparam int unsigned CLOSE_LATENCY = 4;
  localparam int unsigned CHOICE_LATENCY = 2;
  localparam int unsigned NUM_OPTIONS = PC_NUM_K + 1;

  typedef struct packed {
    logic                      valid;
    logic                      force_raw;
    logic                      zero;
    logic                      side_same;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
  } block_t;

  logic                        option_valid;
  logic   [   PC_OPTION_W-1:0] option;
  logic                        block_short;
  logic   [PC_SHORT_LEN_W-1:0] short_len;
  logic                        side_same;

  logic                        reset_done = 1'b0;
  logic                        sample_in;
  logic                        header_in;
  logic                        trailer_in;
  logic                        view_open;
  logic                        view_force_raw;
  logic   [PC_BLOCK_POS_W-1:0] block_fill;
  logic                        block_zero;
  logic                        block_same;
  logic                        sample_zero;
  logic                        zero_so_far;
  logic                        same_so_far;
  logic                        sampled;
  logic                        sampled_before;
  logic                        block_zero_before;
  logic                        block_same_before;
  block_t                      block_in;
  block_t                      block_line        [ CLOSE_LATENCY];
  block_t                      block_out;
  logic   [     PC_COST_W-1:0] costs_s2          [   NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] costs_line        [CHOICE_LATENCY] [NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] costs_out         [   NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] chosen_cost;

  vhc_pc_select_cost u_cost (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .predict_select_valid  (item_valid),
      .predict_select_item   (item),
      .cost_ring_option_valid(option_valid),
      .cost_ring_option      (option),
      .cost_ring_block_short (block_short),
      .cost_ring_short_len   (short_len),
      .cost_ring_side_same   (side_same)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Keep items in view order, with each sample at its place in the block
  assign header_in  = item_valid && item.kind == PC_KIND_HEADER;
  assign sample_in  = item_valid && item.kind == PC_KIND_SAMPLE;
  assign trailer_in = item_valid && item.kind == PC_KIND_TRAILER;

  always_comb begin
    if (item_valid) begin
      assume (item.kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});
      assume ((item.kind == PC_KIND_HEADER) == !view_open);
    end
    if (sample_in) begin
      assume (item.block_pos == block_fill);
    end
  end

  // Follow the open view and block
  assign sample_zero = item.word[PC_VALUE_W-1:0] == '0;
  assign zero_so_far = (block_fill == '0) || block_zero;
  assign same_so_far = (block_fill == '0) || block_same;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_open  <= 1'b0;
      block_fill <= '0;
    end else if (header_in) begin
      view_open  <= 1'b1;
      block_fill <= '0;
    end else if (trailer_in) begin
      view_open  <= 1'b0;
      block_fill <= '0;
    end else if (sample_in) begin
      block_fill <= block_fill + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (header_in) begin
      view_force_raw <= item.force_raw;
    end
    if (sample_in) begin
      block_zero <= zero_so_far && sample_zero;
      block_same <= same_so_far && item.side_same;
    end
  end

  // Delay the block flags to the cost stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled        <= 1'b0;
      sampled_before <= 1'b0;
    end else begin
      sampled        <= sampled || sample_in;
      sampled_before <= sampled;
    end
    block_zero_before <= block_zero;
    block_same_before <= block_same;
  end

  // Describe each block as it closes, at its sixteenth sample or at the trailer
  always_comb begin
    block_in = '0;
    if (sample_in && block_fill == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1)) begin
      block_in = '{
          valid: 1'b1,
          force_raw: view_force_raw,
          zero: zero_so_far && sample_zero && same_so_far && item.side_same,
          side_same: same_so_far && item.side_same,
          block_short: 1'b0,
          short_len: '0
      };
    end else if (trailer_in && block_fill != '0) begin
      block_in = '{
          valid: 1'b1,
          force_raw: view_force_raw,
          zero: block_zero && block_same,
          side_same: block_same,
          block_short: 1'b1,
          short_len: block_fill
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CLOSE_LATENCY; stage++) begin
        block_line[stage] <= '0;
      end
    end else begin
      block_line[0] <= block_in;
      for (int stage = 1; stage < CLOSE_LATENCY; stage++) begin
        block_line[stage] <= block_line[stage-1];
      end
    end
  end

  assign block_out = block_line[CLOSE_LATENCY-1];

  // Option of each block follows its close, with its length and side fields
  always_comb begin
    if (rst_n) begin
      assert (option_valid == block_out.valid);
      if (block_out.valid) begin
        assert (block_short == block_out.block_short);
        assert (short_len == block_out.short_len);
        assert (side_same == block_out.side_same);
      end
    end
  end

  // Take the costs where the choice starts
  // The Rice sums are cut loose in the script, so they hold any value here.
  always_comb begin
    for (int k = 0; k < PC_NUM_K; k++) begin
      costs_s2[k] = u_cost.cost_s2[k];
    end
    costs_s2[PC_NUM_K] = u_cost.close_info_s2.raw_cost;
  end

  always_ff @(posedge clk) begin
    costs_line[0] <= costs_s2;
    for (int stage = 1; stage < CHOICE_LATENCY; stage++) begin
      costs_line[stage] <= costs_line[stage-1];
    end
  end

  assign costs_out   = costs_line[CHOICE_LATENCY-1];
  assign chosen_cost = costs_out[(option<PC_OPT_RAW)?option : PC_OPT_RAW];

  // RAW cost is 24 bits a sample of the block
  always_comb begin
    if (rst_n && option_valid) begin
      assert (costs_out[PC_NUM_K] == PC_COST_W'(PC_RAW_LEN) * (block_out.block_short ?
          PC_COST_W'(block_out.short_len) : PC_COST_W'(PC_BLOCK_LEN)));
    end
  end

  // Force RAW first, then ZERO, then the cheapest option with the lowest code
  always_comb begin
    if (rst_n && option_valid) begin
      if (block_out.force_raw) begin
        assert (option == PC_OPT_RAW);
      end else if (block_out.zero) begin
        assert (option == PC_OPT_ZERO);
      end else begin
        assert (option <= PC_OPT_RAW);
        for (int k = 0; k < NUM_OPTIONS; k++) begin
          assert (chosen_cost <= costs_out[k]);
          if (PC_OPTION_W'(k) < option) begin
            assert (chosen_cost < costs_out[k]);
          end
        end
      end
    end
  end

  // Pipeline flags that close the induction
  always_comb begin
    if (rst_n) begin
      assert (u_cost.close_s1 == block_line[0].valid);
      assert (u_cost.close_s2 == block_line[1].valid);
      assert (u_cost.close_s3 == block_line[2].valid);
      assert (u_cost.close_s4 == block_line[3].valid);
      assert (u_cost.block_open == (block_fill != '0));
      assert (u_cost.block_fill == block_fill);
      assert (!view_open || (u_cost.view_force_raw == view_force_raw));
      if (block_line[0].valid) begin
        assert (u_cost.close_info_s1.force_raw == block_line[0].force_raw);
        assert (u_cost.close_info_s1.block_short == block_line[0].block_short);
        assert (u_cost.close_info_s1.short_len == block_line[0].short_len);
      end
      if (block_line[1].valid) begin
        assert (u_cost.block_info_s2.force_raw == block_line[1].force_raw);
        assert (u_cost.block_info_s2.zero == block_line[1].zero);
        assert (u_cost.block_info_s2.side_same == block_line[1].side_same);
        assert (u_cost.block_info_s2.block_short == block_line[1].block_short);
        assert (u_cost.block_info_s2.short_len == block_line[1].short_len);
      end
      if (block_line[2].valid) begin
        assert (u_cost.block_info_s3.force_raw == block_line[2].force_raw);
        assert (u_cost.block_info_s3.zero == block_line[2].zero);
        assert (u_cost.block_info_s3.side_same == block_line[2].side_same);
        assert (u_cost.block_info_s3.block_short == block_line[2].block_short);
        assert (u_cost.block_info_s3.short_len == block_line[2].short_len);
      end
      assert (sampled || (block_fill == '0));
      assert (view_open || (block_fill == '0));
      if (sampled_before) begin
        assert (u_cost.zero_s2 == block_zero_before);
        assert (u_cost.side_same_s2 == block_same_before);
      end
    end
  end

endmodule
