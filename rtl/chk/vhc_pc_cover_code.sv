// Compressor coding cover points

module vhc_pc_cover_code
  import vhc_pc_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         select_code_valid,
    // Only the coding fields of the item are covered
    // verilator lint_off UNUSEDSIGNAL
    input pc_sel_item_t select_code_item
    // verilator lint_on UNUSEDSIGNAL
);

  logic                      reset_armed;
  logic                      reset_seen;
  logic                      checks_off;
  logic                      sample_in;
  logic                      block_start;
  logic [PC_BLOCK_POS_W-1:0] position_next;
  logic [PC_BLOCK_POS_W-1:0] position;
  logic [    PC_VALUE_W-1:0] quotient;
  logic                      escape;

  // Count only after the first reset
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off  = !rst_n || !reset_seen;

  // Track the sample's place in its block
  assign sample_in   = select_code_valid && select_code_item.kind == PC_KIND_SAMPLE;
  assign block_start = sample_in && select_code_item.block_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_next <= '0;
    end else if (sample_in) begin
      position_next <= block_start ? PC_BLOCK_POS_W'(1) : position_next + 1'b1;
    end
  end

  assign position = block_start ? '0 : position_next;

  // Find an escape from the quotient of its Rice option
  assign quotient = select_code_item.word[PC_VALUE_W-1:0] >> select_code_item.option;
  assign escape = sample_in && select_code_item.option < PC_OPTION_W'(PC_NUM_K)
      && quotient >= PC_VALUE_W'(PC_ESCAPE_Q);

  // Every option that the choice can make
  // Rice 23 is left out, because Rice 22 or RAW always wins over it.
  option_rice_0 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(0));

  option_rice_1 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(1));

  option_rice_2 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(2));

  option_rice_3 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(3));

  option_rice_4 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(4));

  option_rice_5 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(5));

  option_rice_6 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(6));

  option_rice_7 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(7));

  option_rice_8 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(8));

  option_rice_9 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(9));

  option_rice_10 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(10));

  option_rice_11 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(11));

  option_rice_12 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(12));

  option_rice_13 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(13));

  option_rice_14 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(14));

  option_rice_15 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(15));

  option_rice_16 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(16));

  option_rice_17 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(17));

  option_rice_18 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(18));

  option_rice_19 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(19));

  option_rice_20 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(20));

  option_rice_21 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(21));

  option_rice_22 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPTION_W'(22));

  option_raw :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPT_RAW);

  option_zero :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.option == PC_OPT_ZERO);

  // An escape in every place of a block
  escape_position_0 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(0));

  escape_position_1 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(1));

  escape_position_2 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(2));

  escape_position_3 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(3));

  escape_position_4 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(4));

  escape_position_5 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(5));

  escape_position_6 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(6));

  escape_position_7 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(7));

  escape_position_8 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(8));

  escape_position_9 :
  cover property (@(posedge clk) disable iff (checks_off) escape && position == PC_BLOCK_POS_W'(9));

  escape_position_10 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(10));

  escape_position_11 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(11));

  escape_position_12 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(12));

  escape_position_13 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(13));

  escape_position_14 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(14));

  escape_position_15 :
  cover property (@(posedge clk) disable iff (checks_off)
      escape && position == PC_BLOCK_POS_W'(15));

  // Every length of a short block
  short_length_1 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(1));

  short_length_2 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(2));

  short_length_3 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(3));

  short_length_4 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(4));

  short_length_5 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(5));

  short_length_6 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(6));

  short_length_7 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(7));

  short_length_8 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(8));

  short_length_9 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(9));

  short_length_10 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(10));

  short_length_11 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(11));

  short_length_12 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(12));

  short_length_13 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(13));

  short_length_14 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(14));

  short_length_15 :
  cover property (@(posedge clk) disable iff (checks_off)
      block_start && select_code_item.block_short
      && select_code_item.short_len == PC_SHORT_LEN_W'(15));

endmodule
