// Coder checker

module vhc_pc_code_chk
  import vhc_pc_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          select_code_valid,
    // The side fields of the item are checked by the unit testbench
    // verilator lint_off UNUSEDSIGNAL
    input pc_sel_item_t  select_code_item,
    // verilator lint_on UNUSEDSIGNAL
    input logic          code_pack_valid,
    input pc_code_item_t code_pack_item,
    input logic          code_ctrl_event_escape,
    input logic          code_ctrl_event_block_zero,
    input logic          code_ctrl_event_block_raw,
    input logic          code_ctrl_event_block_rice
);

  localparam int unsigned LATENCY = 3;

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

  logic      [     LATENCY-1:0] valid_history;
  pc_kind_e                     kind_history      [LATENCY];
  logic      [     PC_IN_W-1:0] word_history      [LATENCY];
  logic                         first_history     [LATENCY];
  logic      [ PC_OPTION_W-1:0] option_history    [LATENCY];
  logic      [PC_ROW_LEN_W-1:0] row_len_history   [LATENCY];
  pc_close_t                    close_history     [LATENCY];
  logic                         sample_out;
  logic      [PC_ITEM_BITS-1:0] bits_after_length;
  logic                         block_first_in;

  // Delay the items by the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], select_code_valid};
    end
  end

  always_ff @(posedge clk) begin
    kind_history[0] <= select_code_item.kind;
    word_history[0] <= select_code_item.word;
    first_history[0] <= select_code_item.block_first;
    option_history[0] <= select_code_item.option;
    row_len_history[0] <= select_code_item.row_len;
    close_history[0] <= select_code_item.close;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      kind_history[stage] <= kind_history[stage-1];
      word_history[stage] <= word_history[stage-1];
      first_history[stage] <= first_history[stage-1];
      option_history[stage] <= option_history[stage-1];
      row_len_history[stage] <= row_len_history[stage-1];
      close_history[stage] <= close_history[stage-1];
    end
  end

  assign sample_out = code_pack_valid && code_pack_item.kind == PC_KIND_SAMPLE;
  assign bits_after_length = code_pack_item.bits << code_pack_item.length;
  assign block_first_in = select_code_valid && select_code_item.kind == PC_KIND_SAMPLE
      && select_code_item.block_first;

  // Items in
  in_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(select_code_valid));

  in_item_known :
  assert property (@(posedge clk) disable iff (checks_off) select_code_valid |-> !$isunknown(
      select_code_item.kind
  ));

  in_option_used :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid && select_code_item.kind == PC_KIND_SAMPLE |->
      select_code_item.option <= PC_OPT_ZERO);

  in_short_len_nonzero :
  assert property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short |-> select_code_item.short_len != '0);

  // Fixed latency, in order
  out_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(code_pack_valid));

  out_valid_delayed :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid == valid_history[LATENCY-1]);

  out_known :
  assert property (@(posedge clk) disable iff (checks_off) code_pack_valid |-> !$isunknown(
      code_pack_item
  ));

  out_kind_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid |-> code_pack_item.kind == kind_history[LATENCY-1]);

  out_word_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid && code_pack_item.kind != PC_KIND_SAMPLE |->
      code_pack_item.word == word_history[LATENCY-1]);

  out_row_len_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid && code_pack_item.kind == PC_KIND_HEADER |->
      code_pack_item.row_len == row_len_history[LATENCY-1]);

  // Item bits within the bound and left-aligned
  length_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid |-> code_pack_item.length <= PC_ITEM_LEN_W'(PC_ITEM_BITS));

  bits_beyond_length_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid |-> bits_after_length == '0);

  header_empty :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid && code_pack_item.kind == PC_KIND_HEADER |-> code_pack_item.length == '0);

  trailer_end :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid && code_pack_item.kind == PC_KIND_TRAILER |->
      code_pack_item.length == PC_ITEM_LEN_W'(PC_END_LEN)
      && code_pack_item.bits[PC_ITEM_BITS-1-:PC_END_LEN] == {PC_OPT_END, close_history[LATENCY-1]});

  block_starts_with_option :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && first_history[LATENCY-1] |->
      code_pack_item.length >= PC_ITEM_LEN_W'(PC_OPTION_W));

  zero_block_tail_empty :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_out && !first_history[LATENCY-1] && option_history[LATENCY-1] == PC_OPT_ZERO |->
      code_pack_item.length == '0);

  // Events with their samples
  events_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        code_ctrl_event_escape,
        code_ctrl_event_block_zero,
        code_ctrl_event_block_raw,
        code_ctrl_event_block_rice
      }
  ));

  escape_on_sample :
  assert property (@(posedge clk) disable iff (checks_off)
      code_ctrl_event_escape |-> sample_out && option_history[LATENCY-1] < PC_OPT_RAW
      && code_pack_item.length >= PC_ITEM_LEN_W'(PC_ESCAPE_LEN));

  block_event_once :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {code_ctrl_event_block_zero, code_ctrl_event_block_raw, code_ctrl_event_block_rice}
  ));

  block_event_at_first :
  assert property (@(posedge clk) disable iff (checks_off)
      (sample_out && first_history[LATENCY-1]) == (code_ctrl_event_block_zero
      || code_ctrl_event_block_raw || code_ctrl_event_block_rice));

  // Interesting items
  escape_seen :
  cover property (@(posedge clk) disable iff (checks_off) code_ctrl_event_escape);

  full_length_item :
  cover property (@(posedge clk) disable iff (checks_off)
      code_pack_valid && code_pack_item.length == PC_ITEM_LEN_W'(PC_ITEM_BITS));

  // Each length of a short block
  short_len_1 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 1);

  short_len_2 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 2);

  short_len_3 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 3);

  short_len_4 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 4);

  short_len_5 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 5);

  short_len_6 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 6);

  short_len_7 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 7);

  short_len_8 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 8);

  short_len_9 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 9);

  short_len_10 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 10);

  short_len_11 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 11);

  short_len_12 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 12);

  short_len_13 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 13);

  short_len_14 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 14);

  short_len_15 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.block_short && select_code_item.short_len == 15);

  // Options at the ends of the code range
  option_raw :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.option == PC_OPT_RAW);

  option_zero_short :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.option == PC_OPT_ZERO && select_code_item.block_short);

  option_largest_k :
  cover property (@(posedge clk) disable iff (checks_off)
      block_first_in && select_code_item.option == PC_OPTION_W'(PC_NUM_K - 1));

endmodule
