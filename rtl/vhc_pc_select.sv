// Option selection

module vhc_pc_select
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           predict_select_valid,
    input pc_resid_item_t predict_select_item,

    output logic         select_code_valid,
    output pc_sel_item_t select_code_item
);

  logic                      cost_ring_option_valid;
  logic [   PC_OPTION_W-1:0] cost_ring_option;
  logic                      cost_ring_block_short;
  logic [PC_SHORT_LEN_W-1:0] cost_ring_short_len;
  logic                      cost_ring_side_same;

  // Choose each block's option
  vhc_pc_select_cost u_cost (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .predict_select_valid  (predict_select_valid),
      .predict_select_item   (predict_select_item),
      .cost_ring_option_valid(cost_ring_option_valid),
      .cost_ring_option      (cost_ring_option),
      .cost_ring_block_short (cost_ring_block_short),
      .cost_ring_short_len   (cost_ring_short_len),
      .cost_ring_side_same   (cost_ring_side_same)
  );

  // Hold items until their block's option is known
  vhc_pc_select_ring u_ring (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .predict_select_valid  (predict_select_valid),
      .predict_select_item   (predict_select_item),
      .cost_ring_option_valid(cost_ring_option_valid),
      .cost_ring_option      (cost_ring_option),
      .cost_ring_block_short (cost_ring_block_short),
      .cost_ring_short_len   (cost_ring_short_len),
      .cost_ring_side_same   (cost_ring_side_same),
      .select_code_valid     (select_code_valid),
      .select_code_item      (select_code_item)
  );

endmodule
