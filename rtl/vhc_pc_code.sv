// Block and sample coder

module vhc_pc_code
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         select_code_valid,
    input pc_sel_item_t select_code_item,

    output logic          code_pack_valid,
    output pc_code_item_t code_pack_item,

    output logic code_ctrl_event_escape,
    output logic code_ctrl_event_block_zero,
    output logic code_ctrl_event_block_raw,
    output logic code_ctrl_event_block_rice
);

  localparam int unsigned CODEWORD_W = PC_ESCAPE_LEN;
  localparam int unsigned SIDE_BITS_W = 1 + PC_SIDE_W;
  localparam int unsigned BLOCK_HEADER_W = PC_OPTION_W + PC_SHORT_LEN_W + PC_OPTION_W + 1;
  localparam int unsigned BODY_W = CODEWORD_W + SIDE_BITS_W;
  localparam int unsigned QUOTIENT_W = $clog2(PC_ESCAPE_Q);
  localparam int unsigned HEADER_LEN_W = $clog2(BLOCK_HEADER_W + 1);
  localparam int unsigned SIDE_LEN_W = $clog2(SIDE_BITS_W + 1);
  localparam int unsigned UNARY_PAD_W = CODEWORD_W - 1 - PC_VALUE_W;
  localparam int unsigned END_PAD_W = CODEWORD_W - PC_END_LEN;

  localparam logic [PC_CODE_LEN_W-1:0] ESCAPE_LEN = PC_CODE_LEN_W'(PC_ESCAPE_LEN);
  localparam logic [PC_CODE_LEN_W-1:0] RAW_LEN = PC_CODE_LEN_W'(PC_RAW_LEN);
  localparam logic [PC_CODE_LEN_W-1:0] END_LEN = PC_CODE_LEN_W'(PC_END_LEN);
  localparam logic [HEADER_LEN_W-1:0] OPTION_LEN = HEADER_LEN_W'(PC_OPTION_W);
  localparam logic [HEADER_LEN_W-1:0] SHORT_LEN = HEADER_LEN_W'(PC_OPTION_W + PC_SHORT_LEN_W);
  localparam logic [SIDE_LEN_W-1:0] SIDE_FIELD_LEN = SIDE_LEN_W'(SIDE_BITS_W);

  // Stage s1: quotient and remainder of the Rice code
  logic      [    PC_VALUE_W-1:0] mapped_in;
  logic      [        PC_K_W-1:0] remainder_shift;
  logic      [    PC_VALUE_W-1:0] quotient_in;

  logic                           valid_s1;
  pc_kind_e                       kind_s1;
  logic      [       PC_IN_W-1:0] word_s1;
  logic      [  PC_ROW_LEN_W-1:0] row_len_s1;
  pc_close_t                      close_s1;
  logic                           side_same_s1;
  logic                           block_first_s1;
  logic      [   PC_OPTION_W-1:0] option_s1;
  logic                           block_short_s1;
  logic      [PC_SHORT_LEN_W-1:0] short_len_s1;
  logic                           block_side_same_s1;
  logic      [    QUOTIENT_W-1:0] quotient_s1;
  logic                           escape_s1;
  logic      [    PC_VALUE_W-1:0] remainder_s1;

  // Stage s2: block header, codeword and side bits
  logic                           sample_s1;
  logic                           rice_s1;
  logic                           zero_s1;
  logic                           raw_s1;
  pc_resid_t                      resid_s1;
  logic      [    CODEWORD_W-1:0] unary_base_s1;
  logic      [BLOCK_HEADER_W-1:0] header_next_s1;
  logic      [  HEADER_LEN_W-1:0] header_len_next_s1;
  logic      [    CODEWORD_W-1:0] codeword_next_s1;
  logic      [ PC_CODE_LEN_W-1:0] codeword_len_next_s1;
  logic      [   SIDE_BITS_W-1:0] side_bits_next_s1;
  logic      [    SIDE_LEN_W-1:0] side_len_next_s1;

  logic                           valid_s2;
  pc_kind_e                       kind_s2;
  logic      [       PC_IN_W-1:0] word_s2;
  logic      [  PC_ROW_LEN_W-1:0] row_len_s2;
  logic      [BLOCK_HEADER_W-1:0] header_s2;
  logic      [  HEADER_LEN_W-1:0] header_len_s2;
  logic      [    CODEWORD_W-1:0] codeword_s2;
  logic      [ PC_CODE_LEN_W-1:0] codeword_len_s2;
  logic      [   SIDE_BITS_W-1:0] side_bits_s2;
  logic      [    SIDE_LEN_W-1:0] side_len_s2;
  logic                           escape_s2;
  logic                           block_zero_s2;
  logic                           block_raw_s2;
  logic                           block_rice_s2;

  // Stage s3: item bits
  logic      [        BODY_W-1:0] side_placed_s2;
  logic      [        BODY_W-1:0] body_s2;
  logic      [  PC_ITEM_BITS-1:0] body_placed_s2;
  logic      [  PC_ITEM_BITS-1:0] bits_s2;
  logic      [ PC_ITEM_LEN_W-1:0] length_s2;

  // Split the Rice code of the incoming sample
  assign mapped_in = select_code_item.word[PC_VALUE_W-1:0];
  assign remainder_shift = PC_K_W'(PC_VALUE_W) - select_code_item.option;
  assign quotient_in = mapped_in >> select_code_item.option;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= select_code_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_code_valid) begin
      kind_s1            <= select_code_item.kind;
      word_s1            <= select_code_item.word;
      row_len_s1         <= select_code_item.row_len;
      close_s1           <= select_code_item.close;
      side_same_s1       <= select_code_item.side_same;
      block_first_s1     <= select_code_item.block_first;
      option_s1          <= select_code_item.option;
      block_short_s1     <= select_code_item.block_short;
      short_len_s1       <= select_code_item.short_len;
      block_side_same_s1 <= select_code_item.block_side_same;
      quotient_s1        <= quotient_in[QUOTIENT_W-1:0];
      escape_s1          <= |quotient_in[PC_VALUE_W-1:QUOTIENT_W];
      remainder_s1       <= mapped_in << remainder_shift;
    end
  end

  // Classify the block option
  assign sample_s1 = valid_s1 && kind_s1 == PC_KIND_SAMPLE;
  assign rice_s1 = option_s1 < PC_OPT_RAW;
  assign raw_s1 = option_s1 == PC_OPT_RAW;
  assign zero_s1 = option_s1 == PC_OPT_ZERO;
  assign resid_s1 = pc_resid_t'(word_s1);

  // Form the block header, with the count of a short block ahead of the option
  always_comb begin
    header_next_s1 = {PC_OPT_SHORT, short_len_s1, option_s1, block_side_same_s1 && !zero_s1};
    header_len_next_s1 = OPTION_LEN + HEADER_LEN_W'(!zero_s1);
    if (!block_short_s1) begin
      header_next_s1 = header_next_s1 << (PC_OPTION_W + PC_SHORT_LEN_W);
    end else begin
      header_len_next_s1 = SHORT_LEN + header_len_next_s1;
    end
    if (!block_first_s1 || !sample_s1) begin
      header_next_s1 = '0;
      header_len_next_s1 = '0;
    end
  end

  // Form the codeword, or the END field of a trailer
  // Inverting around the right shift fills the unary prefix with ones and leaves its stop bit 0.
  assign unary_base_s1 = {1'b0, remainder_s1, UNARY_PAD_W'(0)};

  always_comb begin
    codeword_next_s1 = '0;
    codeword_len_next_s1 = '0;
    if (kind_s1 == PC_KIND_TRAILER) begin
      codeword_next_s1 = {PC_OPT_END, close_s1, END_PAD_W'(0)};
      codeword_len_next_s1 = END_LEN;
    end else if (kind_s1 == PC_KIND_SAMPLE) begin
      if (rice_s1 && escape_s1) begin
        codeword_next_s1 = {{PC_ESCAPE_Q{1'b1}}, resid_s1.mapped};
        codeword_len_next_s1 = ESCAPE_LEN;
      end else if (rice_s1) begin
        codeword_next_s1 = ~(~unary_base_s1 >> quotient_s1);
        codeword_len_next_s1 = PC_CODE_LEN_W'(quotient_s1) + PC_CODE_LEN_W'(option_s1) + 1'b1;
      end else if (raw_s1) begin
        codeword_next_s1 = {resid_s1.mapped, PC_ESCAPE_Q'(0)};
        codeword_len_next_s1 = RAW_LEN;
      end
    end
  end

  // Form the side bits of a block whose side fields change
  always_comb begin
    side_bits_next_s1 = '0;
    side_len_next_s1  = '0;
    if (sample_s1 && !zero_s1 && !block_side_same_s1) begin
      if (side_same_s1) begin
        side_len_next_s1 = SIDE_LEN_W'(1);
      end else begin
        side_bits_next_s1 = {1'b1, resid_s1.side};
        side_len_next_s1  = SIDE_FIELD_LEN;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= 1'b0;
      escape_s2     <= 1'b0;
      block_zero_s2 <= 1'b0;
      block_raw_s2  <= 1'b0;
      block_rice_s2 <= 1'b0;
    end else begin
      valid_s2      <= valid_s1;
      escape_s2     <= sample_s1 && rice_s1 && escape_s1;
      block_zero_s2 <= sample_s1 && block_first_s1 && zero_s1;
      block_raw_s2  <= sample_s1 && block_first_s1 && raw_s1;
      block_rice_s2 <= sample_s1 && block_first_s1 && rice_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      kind_s2         <= kind_s1;
      word_s2         <= word_s1;
      row_len_s2      <= row_len_s1;
      header_s2       <= header_next_s1;
      header_len_s2   <= header_len_next_s1;
      codeword_s2     <= codeword_next_s1;
      codeword_len_s2 <= codeword_len_next_s1;
      side_bits_s2    <= side_bits_next_s1;
      side_len_s2     <= side_len_next_s1;
    end
  end

  // Join codeword and side bits, then place them behind the block header
  assign side_placed_s2 = {side_bits_s2, CODEWORD_W'(0)} >> codeword_len_s2;
  assign body_s2 = {codeword_s2, SIDE_BITS_W'(0)} | side_placed_s2;
  assign body_placed_s2 = {body_s2, (PC_ITEM_BITS - BODY_W)'(0)} >> header_len_s2;
  assign bits_s2 = {header_s2, (PC_ITEM_BITS - BLOCK_HEADER_W)'(0)} | body_placed_s2;
  assign length_s2 = PC_ITEM_LEN_W'(header_len_s2) + PC_ITEM_LEN_W'(codeword_len_s2)
      + PC_ITEM_LEN_W'(side_len_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_pack_valid            <= 1'b0;
      code_ctrl_event_escape     <= 1'b0;
      code_ctrl_event_block_zero <= 1'b0;
      code_ctrl_event_block_raw  <= 1'b0;
      code_ctrl_event_block_rice <= 1'b0;
    end else begin
      code_pack_valid            <= valid_s2;
      code_ctrl_event_escape     <= escape_s2;
      code_ctrl_event_block_zero <= block_zero_s2;
      code_ctrl_event_block_raw  <= block_raw_s2;
      code_ctrl_event_block_rice <= block_rice_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      code_pack_item.kind    <= kind_s2;
      code_pack_item.bits    <= bits_s2;
      code_pack_item.length  <= length_s2;
      code_pack_item.word    <= word_s2;
      code_pack_item.row_len <= row_len_s2;
    end
  end

endmodule
