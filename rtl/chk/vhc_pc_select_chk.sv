// Option selection checker

module vhc_pc_select_chk
  import vhc_pc_pkg::*;
#(
    parameter  int unsigned QUEUE_COUNT_W = $clog2(PC_OPTION_QUEUE_DEPTH + 1),
    localparam int unsigned RING_COUNT_W  = $clog2(PC_RING_DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                predict_select_valid,
    input pc_resid_item_t                      predict_select_item,
    input logic                                cost_ring_option_valid,
    input logic           [   PC_OPTION_W-1:0] cost_ring_option,
    input logic                                cost_ring_block_short,
    input logic           [PC_SHORT_LEN_W-1:0] cost_ring_short_len,
    input logic                                cost_ring_side_same,
    input logic                                select_code_valid,
    input pc_sel_item_t                        select_code_item,
    input logic                                ring_write,
    input logic                                ring_read,
    input logic           [  RING_COUNT_W-1:0] ring_count,
    input logic                                ring_head_sample,
    input logic                                queue_push,
    input logic                                queue_pop,
    input logic           [ QUEUE_COUNT_W-1:0] queue_count
);

  // The option is pushed four cycles after the item that closes its block, and can release the
  // block's first sample in the cycle after
  localparam int unsigned PUSH_DELAY = 4;
  localparam int unsigned SHADOW_DEPTH = 2 * PC_RING_DEPTH;
  localparam int unsigned SHADOW_ADDR_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned OPTION_SHADOW_DEPTH = 2 * PC_OPTION_QUEUE_DEPTH;
  localparam int unsigned OPTION_SHADOW_ADDR_W = $clog2(OPTION_SHADOW_DEPTH);
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned WAIT_W = 12;
  localparam logic [PC_SHORT_LEN_W-1:0] LAST_POS = PC_SHORT_LEN_W'(PC_BLOCK_LEN - 1);
  localparam logic [WAIT_W-1:0] LONG_WAIT = WAIT_W'(1000);
  localparam int unsigned DEEP_RING = 20;
  localparam int unsigned DEEP_QUEUE = 4;

  if (PUSH_DELAY + 1 > PC_SELECT_LATENCY_MAX) begin : g_latency_check
    $error("vhc_pc_select_chk: option latency above the budget");
  end

  typedef struct packed {
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
  } close_t;

  typedef struct packed {
    logic [PC_OPTION_W-1:0]    option;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      block_side_same;
  } block_fields_t;

  typedef struct packed {
    pc_kind_e                kind;
    logic [PC_IN_W-1:0]      word;
    logic                    side_same;
    logic [PC_ROW_LEN_W-1:0] row_len;
    pc_close_t               close;
  } shadow_t;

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

  logic                               sample_in;
  logic                               trailer_in;
  logic                               header_in;
  logic                               close_in;
  close_t                             close_info_in;
  logic          [PC_SHORT_LEN_W-1:0] in_fill;
  logic          [        WAIT_W-1:0] open_wait;
  logic          [    PUSH_DELAY-1:0] close_history;
  close_t                             close_info_history[         PUSH_DELAY];
  shadow_t                            shadow_in;
  shadow_t                            shadow            [       SHADOW_DEPTH];
  shadow_t                            shadow_out;
  logic          [       TOTAL_W-1:0] written_total;
  logic          [       TOTAL_W-1:0] out_total;
  logic          [   PC_OPTION_W-1:0] option_shadow     [OPTION_SHADOW_DEPTH];
  logic          [       TOTAL_W-1:0] pushed_total;
  logic          [       TOTAL_W-1:0] blocks_out_total;
  logic                               sample_out;
  logic                               block_end_out;
  logic          [PC_SHORT_LEN_W-1:0] out_fill;
  block_fields_t                      out_block;

  assign sample_in = predict_select_valid && (predict_select_item.kind == PC_KIND_SAMPLE);
  assign trailer_in = predict_select_valid && (predict_select_item.kind == PC_KIND_TRAILER);
  assign header_in = predict_select_valid && (predict_select_item.kind == PC_KIND_HEADER);
  assign close_in = (sample_in && (in_fill == LAST_POS)) || (trailer_in && (in_fill != '0));
  assign close_info_in = '{block_short: trailer_in, short_len: trailer_in ? in_fill : '0};

  // Follow blocks of the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_fill <= '0;
    end else if (sample_in) begin
      in_fill <= in_fill + 1'b1;
    end else if (trailer_in || header_in) begin
      in_fill <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_wait <= '0;
    end else if (predict_select_valid || in_fill == '0) begin
      open_wait <= '0;
    end else if (open_wait != '1) begin
      open_wait <= open_wait + 1'b1;
    end
  end

  // Delay block closes to their option push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_history <= '0;
    end else begin
      close_history <= {close_history[PUSH_DELAY-2:0], close_in};
    end
  end

  always_ff @(posedge clk) begin
    close_info_history[0] <= close_info_in;
    for (int stage = 1; stage < PUSH_DELAY; stage++) begin
      close_info_history[stage] <= close_info_history[stage-1];
    end
  end

  // Record items in input order
  always_comb begin
    shadow_in = '0;
    shadow_in.kind = predict_select_item.kind;
    shadow_in.word = predict_select_item.word;
    if (sample_in) begin
      shadow_in.side_same = predict_select_item.side_same;
    end
    if (header_in) begin
      shadow_in.row_len = predict_select_item.row_len;
    end
    if (trailer_in) begin
      shadow_in.close = predict_select_item.close;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_total <= '0;
    end else if (predict_select_valid) begin
      written_total <= written_total + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (predict_select_valid) begin
      shadow[written_total[SHADOW_ADDR_W-1:0]] <= shadow_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_total <= '0;
    end else if (select_code_valid) begin
      out_total <= out_total + 1'b1;
    end
  end

  assign shadow_out = shadow[out_total[SHADOW_ADDR_W-1:0]];

  // Record options in block order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total <= '0;
    end else if (cost_ring_option_valid) begin
      pushed_total <= pushed_total + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cost_ring_option_valid) begin
      option_shadow[pushed_total[OPTION_SHADOW_ADDR_W-1:0]] <= cost_ring_option;
    end
  end

  // Follow blocks of the output
  assign sample_out = select_code_valid && (select_code_item.kind == PC_KIND_SAMPLE);
  assign block_end_out = sample_out && (out_fill == (select_code_item.block_short ?
      select_code_item.short_len - 1'b1 : LAST_POS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fill <= '0;
    end else if (sample_out) begin
      out_fill <= block_end_out ? '0 : out_fill + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_out_total <= '0;
    end else if (sample_out && select_code_item.block_first) begin
      blocks_out_total <= blocks_out_total + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_out && select_code_item.block_first) begin
      out_block <= '{
          option: select_code_item.option,
          block_short: select_code_item.block_short,
          short_len: select_code_item.short_len,
          block_side_same: select_code_item.block_side_same
      };
    end
  end

  // Control known out of reset
  input_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(predict_select_valid));

  input_item_known :
  assert property (@(posedge clk) disable iff (checks_off) predict_select_valid |-> !$isunknown(
      predict_select_item
  ));

  option_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(cost_ring_option_valid));

  option_known :
  assert property (@(posedge clk) disable iff (checks_off) cost_ring_option_valid |-> !$isunknown(
      {cost_ring_option, cost_ring_block_short, cost_ring_short_len, cost_ring_side_same}
  ));

  output_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(select_code_valid));

  output_item_known :
  assert property (@(posedge clk) disable iff (checks_off) select_code_valid |-> !$isunknown(
      select_code_item
  ));

  // Input follows the block structure
  input_kind_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      predict_select_valid |-> predict_select_item.kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});

  input_block_pos_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_in |-> predict_select_item.block_pos == in_fill);

  input_header_between_blocks :
  assert property (@(posedge clk) disable iff (checks_off) header_in |-> in_fill == '0);

  input_trailer_count_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      trailer_in |-> predict_select_item.close.count[PC_SHORT_LEN_W-1:0] == in_fill);

  // Option follows its close after a fixed delay
  option_after_close :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid == close_history[PUSH_DELAY-1]);

  option_block_shape :
  assert property (@(posedge clk) disable iff (checks_off) cost_ring_option_valid |->
      cost_ring_block_short == close_info_history[PUSH_DELAY-1].block_short
      && cost_ring_short_len == close_info_history[PUSH_DELAY-1].short_len);

  option_code_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid |-> cost_ring_option <= PC_OPT_ZERO);

  option_zero_same_sides :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_option == PC_OPT_ZERO |-> cost_ring_side_same);

  // Ring and queue stay in bounds
  ring_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_write |-> ring_count < RING_COUNT_W'(PC_RING_DEPTH));

  ring_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) ring_read |-> ring_count != '0);

  ring_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off) ring_count <= RING_COUNT_W'(PC_RING_DEPTH));

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      queue_push |-> queue_count < QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH));

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off) queue_pop |-> queue_count != '0);

  queue_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      queue_count <= QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH));

  // A sample leaves only once its block's option is known
  sample_read_with_option :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_read && ring_head_sample |-> queue_count != '0);

  block_out_after_option :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && select_code_item.block_first |-> blocks_out_total < pushed_total);

  options_in_flight_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      pushed_total - blocks_out_total <= OPTION_SHADOW_DEPTH);

  block_out_option_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && select_code_item.block_first |->
      select_code_item.option == option_shadow[blocks_out_total[OPTION_SHADOW_ADDR_W-1:0]]);

  // Items leave once each, in the order written
  items_in_flight_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      written_total - out_total <= SHADOW_DEPTH);

  output_after_input :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid |-> out_total != written_total);

  output_in_order :
  assert property (@(posedge clk) disable iff (checks_off) select_code_valid |->
      select_code_item.kind == shadow_out.kind && select_code_item.word == shadow_out.word
      && select_code_item.side_same == shadow_out.side_same
      && select_code_item.row_len == shadow_out.row_len && select_code_item.close == shadow_out.close);

  // Block fields hold over a block
  output_block_first :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out |-> select_code_item.block_first == (out_fill == '0));

  output_block_fields_held :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && !select_code_item.block_first |->
      select_code_item.option == out_block.option
      && select_code_item.block_short == out_block.block_short
      && select_code_item.short_len == out_block.short_len
      && select_code_item.block_side_same == out_block.block_side_same);

  output_short_len_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out |-> (select_code_item.short_len != '0) == select_code_item.block_short);

  output_blocks_whole :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid && select_code_item.kind != PC_KIND_SAMPLE |-> out_fill == '0);

  output_block_fields_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid && select_code_item.kind != PC_KIND_SAMPLE |->
      !select_code_item.block_first && select_code_item.option == '0
      && !select_code_item.block_short && select_code_item.short_len == '0
      && !select_code_item.block_side_same);

  // Cover waits and queueing
  ring_deep :
  cover property (@(posedge clk) disable iff (checks_off) ring_count >= RING_COUNT_W'(DEEP_RING));

  head_sample_waits :
  cover property (@(posedge clk) disable iff (checks_off)
      ring_count != '0 && ring_head_sample && queue_count == '0);

  queue_deep :
  cover property (@(posedge clk) disable iff (checks_off) queue_count >= QUEUE_COUNT_W'(DEEP_QUEUE));

  queue_push_and_pop :
  cover property (@(posedge clk) disable iff (checks_off) queue_push && queue_pop);

  non_sample_passes_queued_block :
  cover property (@(posedge clk) disable iff (checks_off)
      ring_read && !ring_head_sample && queue_count != '0);

  trailer_after_long_wait :
  cover property (@(posedge clk) disable iff (checks_off) trailer_in && open_wait >= LONG_WAIT);

  // Cover block kinds
  short_block_one :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_block_short && cost_ring_short_len == 1);

  short_block_fifteen :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_block_short && cost_ring_short_len == LAST_POS);

  option_zero :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_option == PC_OPT_ZERO);

  option_raw :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_option == PC_OPT_RAW);

  option_rice_lowest :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_option == '0);

  // Rice 23 is never chosen: Rice 22 costs no more while every m is below 2^23, and RAW is
  // cheaper than Rice 23 otherwise
  option_rice_highest_reachable :
  cover property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid && cost_ring_option == PC_OPTION_W'(PC_NUM_K - 2));

endmodule
