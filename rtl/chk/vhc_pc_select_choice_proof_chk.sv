// Option choice proof checker

module vhc_pc_select_choice_proof_chk
  import vhc_pc_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                predict_select_valid,
    // Header words, row lengths and close fields play no part in the choice
    // verilator lint_off UNUSEDSIGNAL
    input pc_resid_item_t                      predict_select_item,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                close_s2,
    input logic           [     PC_COST_W-1:0] cost_s2               [PC_NUM_K],
    input logic           [     PC_COST_W-1:0] raw_cost_s2,
    input logic                                cost_ring_option_valid,
    input logic           [   PC_OPTION_W-1:0] cost_ring_option,
    input logic                                cost_ring_block_short,
    input logic           [PC_SHORT_LEN_W-1:0] cost_ring_short_len,
    input logic                                cost_ring_side_same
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

  logic                        header_in;
  logic                        sample_in;
  logic                        trailer_in;
  logic                        view_open;
  logic                        view_force_raw;
  logic   [PC_BLOCK_POS_W-1:0] block_fill;
  logic                        block_zero;
  logic                        block_same;
  logic                        sample_zero;
  logic                        zero_so_far;
  logic                        same_so_far;
  block_t                      block_in;
  block_t                      block_line     [ CLOSE_LATENCY];
  block_t                      block_out;
  logic   [     PC_COST_W-1:0] costs_s2       [   NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] costs_line     [CHOICE_LATENCY] [NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] costs_out      [   NUM_OPTIONS];
  logic   [     PC_COST_W-1:0] chosen_cost;
  logic                        cheapest;
  logic                        lowest_code;

  assign header_in   = predict_select_valid && predict_select_item.kind == PC_KIND_HEADER;
  assign sample_in   = predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE;
  assign trailer_in  = predict_select_valid && predict_select_item.kind == PC_KIND_TRAILER;

  // Follow the open view and block
  assign sample_zero = predict_select_item.word[PC_VALUE_W-1:0] == '0;
  assign zero_so_far = (block_fill == '0) || block_zero;
  assign same_so_far = (block_fill == '0) || block_same;

  always_ff @(posedge clk or negedge rst_n) begin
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
      view_force_raw <= predict_select_item.force_raw;
    end
    if (sample_in) begin
      block_zero <= zero_so_far && sample_zero;
      block_same <= same_so_far && predict_select_item.side_same;
    end
  end

  // Describe each block as it closes
  always_comb begin
    block_in = '0;
    if (sample_in && block_fill == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1)) begin
      block_in = '{
          valid: 1'b1,
          force_raw: view_force_raw,
          zero: zero_so_far && sample_zero && same_so_far && predict_select_item.side_same,
          side_same: same_so_far && predict_select_item.side_same,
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

  always_ff @(posedge clk or negedge rst_n) begin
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

  // Take the costs where the choice starts
  always_comb begin
    for (int k = 0; k < PC_NUM_K; k++) begin
      costs_s2[k] = cost_s2[k];
    end
    costs_s2[PC_NUM_K] = raw_cost_s2;
  end

  always_ff @(posedge clk) begin
    if (close_s2) begin
      costs_line[0] <= costs_s2;
    end
    costs_line[1] <= costs_line[0];
  end

  assign costs_out   = costs_line[CHOICE_LATENCY-1];
  assign chosen_cost = costs_out[(cost_ring_option<PC_OPT_RAW)?cost_ring_option : PC_OPT_RAW];

  always_comb begin
    cheapest = 1'b1;
    lowest_code = 1'b1;
    for (int k = 0; k < NUM_OPTIONS; k++) begin
      if (costs_out[k] < chosen_cost) begin
        cheapest = 1'b0;
      end
      if (PC_OPTION_W'(k) < cost_ring_option && costs_out[k] == chosen_cost) begin
        lowest_code = 1'b0;
      end
    end
  end

  // Items arrive in view order, each sample at its place in the block
  view_order :
  assert property (@(posedge clk) disable iff (checks_off)
      predict_select_valid |-> (predict_select_item.kind == PC_KIND_HEADER) == !view_open);

  sample_place :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_in |-> predict_select_item.block_pos == block_fill);

  // Option of each block follows its close, with its length and side fields
  option_after_close :
  assert property (@(posedge clk) disable iff (checks_off) cost_ring_option_valid == block_out.valid);

  close_choice_aligned :
  assert property (@(posedge clk) disable iff (checks_off) close_s2 == block_line[1].valid);

  option_block_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid |-> cost_ring_block_short == block_out.block_short
      && cost_ring_short_len == block_out.short_len && cost_ring_side_same == block_out.side_same);

  raw_cost_per_sample :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid |-> costs_out[PC_NUM_K] == PC_COST_W'(PC_RAW_LEN) * (block_out.block_short ?
      PC_COST_W'(block_out.short_len) : PC_COST_W'(PC_BLOCK_LEN)));

  // Force RAW first, then ZERO, then the cheapest option with the lowest code
  force_raw_first :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && block_out.force_raw |-> cost_ring_option == PC_OPT_RAW);

  zero_next :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && !block_out.force_raw && block_out.zero |-> cost_ring_option == PC_OPT_ZERO);

  cheapest_lowest_code :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && !block_out.force_raw && !block_out.zero
      |-> cost_ring_option <= PC_OPT_RAW && cheapest && lowest_code);

endmodule
