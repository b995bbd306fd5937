// Coder and packer harness

module vhc_pc_pack_tb
  import vhc_pc_pkg::*;
#(
    localparam int unsigned ITEM_W   = $bits(pc_sel_item_t),
    localparam int unsigned WORDS_W  = PC_WORDS_PER_CYCLE * $bits(pc_out_word_t),
    localparam int unsigned EVENTS_W = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [         ITEM_W-1:0] in_item,
    output logic [PC_WORD_COUNT_W-1:0] out_word_count,
    output logic [        WORDS_W-1:0] out_words,
    output logic [PC_WORD_COUNT_W-1:0] out_release,
    output logic [       EVENTS_W-1:0] out_events
);

  logic                                   code_pack_valid;
  pc_code_item_t                          code_pack_item;
  pc_out_word_t  [PC_WORDS_PER_CYCLE-1:0] pack_egress_words;
  logic                                   code_ctrl_event_escape;
  logic                                   code_ctrl_event_block_zero;
  logic                                   code_ctrl_event_block_raw;
  logic                                   code_ctrl_event_block_rice;

  vhc_pc_code u_code (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .select_code_valid         (in_valid),
      .select_code_item          (pc_sel_item_t'(in_item)),
      .code_pack_valid           (code_pack_valid),
      .code_pack_item            (code_pack_item),
      .code_ctrl_event_escape    (code_ctrl_event_escape),
      .code_ctrl_event_block_zero(code_ctrl_event_block_zero),
      .code_ctrl_event_block_raw (code_ctrl_event_block_raw),
      .code_ctrl_event_block_rice(code_ctrl_event_block_rice)
  );

  vhc_pc_pack u_pack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .code_pack_valid       (code_pack_valid),
      .code_pack_item        (code_pack_item),
      .pack_egress_word_count(out_word_count),
      .pack_egress_words     (pack_egress_words),
      .pack_egress_release   (out_release)
  );

  // Flatten the outputs, word 0 and the escape in the low bits
  assign out_words = pack_egress_words;
  assign out_events = {
    code_ctrl_event_block_rice,
    code_ctrl_event_block_raw,
    code_ctrl_event_block_zero,
    code_ctrl_event_escape
  };

endmodule
