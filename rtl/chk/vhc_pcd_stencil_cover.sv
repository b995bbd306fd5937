// Photon-counting stencil cover points

module vhc_pcd_stencil_cover
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
#(
    localparam int unsigned FIFO_COUNT_W = $clog2(PCD_STENCIL_FIFO_DEPTH) + 1,
    localparam int unsigned CREDIT_W     = $clog2(PCD_OUT_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                  head_valid,
    input logic                                  head_pop,
    // Only the kind, first-row bit and column of the head are read
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_entry_t                    head,
    // verilator lint_on UNUSEDSIGNAL
    input logic               [FIFO_COUNT_W-1:0] fifo_count,
    input logic               [    CREDIT_W-1:0] credit_count,

    input logic drain_active,
    input logic frame_push,
    input logic frame_valid,
    input logic frame_header,

    input logic                                    issue_valid_s3,
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_issue_t                      issue_item_s3,
    input pcd_slot_word_t     [PCD_RING_BANKS-1:0] bank_word_s3
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned DEEP_FIFO = 48;

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is counted before the edge after it.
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

  logic                            head_is_pixel;
  logic                            pop_pixel;
  logic                            pixel_s3;
  logic           [PCD_GEOM_W-1:0] view_row_len_s3;
  logic           [PCD_GEOM_W-1:0] view_num_rows_s3;
  logic                            centre_unrecovered_s3;
  logic                            left_unrecovered_s3;
  // Only some fields of these are read
  // verilator lint_off UNUSEDSIGNAL
  pcd_frame_t                      frame_s3;
  pcd_slot_word_t                  right_word_s3;
  pcd_slot_word_t                  above_word_s3;
  pcd_slot_word_t                  below_word_s3;
  // verilator lint_on UNUSEDSIGNAL

  assign head_is_pixel = head.kind == PCD_KIND_PIXEL;
  assign pop_pixel = head_pop && head_is_pixel;

  // Follow the window
  assign pixel_s3 = issue_valid_s3 && (issue_item_s3.kind == PCD_KIND_PIXEL);
  assign frame_s3 = pcd_frame_t'(issue_item_s3.body[PCD_FRAME_W-1:0]);
  assign right_word_s3 = bank_word_s3[issue_item_s3.right_bank];
  assign above_word_s3 = bank_word_s3[!issue_item_s3.right_bank];
  assign below_word_s3 = pcd_slot_word_t'(issue_item_s3.body[PCD_SLOT_WORD_W-1:0]);

  always_ff @(posedge clk) begin
    if (issue_valid_s3 && issue_item_s3.kind == PCD_KIND_HEADER) begin
      view_row_len_s3  <= frame_s3.row_len;
      view_num_rows_s3 <= frame_s3.num_rows;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_unrecovered_s3 <= 1'b0;
      left_unrecovered_s3   <= 1'b0;
    end else if (pixel_s3) begin
      centre_unrecovered_s3 <= right_word_s3.flags[PCD_FLAG_UNRECOVERED];
      left_unrecovered_s3   <= centre_unrecovered_s3;
    end
  end

  // Cover the drain meeting the next view, full storage, and credit running out
  drain_overlaps_next_view :
  cover property (@(posedge clk) disable iff (checks_off)
      pop_pixel && head.row_zero && drain_active);

  first_row_waits_for_ring :
  cover property (@(posedge clk) disable iff (checks_off)
      head_valid && head_is_pixel && head.row_zero && !head_pop);

  frame_waits_for_queue :
  cover property (@(posedge clk) disable iff (checks_off)
      head_valid && !head_is_pixel && !head_pop);

  header_waits_for_drain :
  cover property (@(posedge clk) disable iff (checks_off) frame_header && drain_active);

  trailer_waits_for_drain :
  cover property (@(posedge clk) disable iff (checks_off)
      head_pop && head.kind == PCD_KIND_TRAILER && frame_push && drain_active);

  first_row_passes_queued_frame :
  cover property (@(posedge clk) disable iff (checks_off)
      pop_pixel && head.row_zero && frame_valid);

  credit_exhausted :
  cover property (@(posedge clk) disable iff (checks_off)
      credit_count == '0 && (drain_active || frame_valid || head_valid));

  fifo_deep :
  cover property (@(posedge clk) disable iff (checks_off) fifo_count >= FIFO_COUNT_W'(DEEP_FIFO));

  // Cover every substitution case
  substitute_left_edge :
  cover property (@(posedge clk) disable iff (checks_off) pixel_s3 && issue_item_s3.column == '0);

  substitute_right_edge :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && issue_item_s3.column == view_row_len_s3 - 1'b1);

  substitute_top_edge :
  cover property (@(posedge clk) disable iff (checks_off) pixel_s3 && issue_item_s3.row == '0);

  substitute_bottom_edge :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && issue_item_s3.row == view_num_rows_s3 - 1'b1);

  substitute_short_below :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && issue_item_s3.below_missing && issue_item_s3.row + 1'b1 < view_num_rows_s3);

  substitute_short_right :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && issue_item_s3.right_missing && issue_item_s3.column + 1'b1 < view_row_len_s3);

  substitute_unrecovered_left :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && issue_item_s3.column > PCD_GEOM_W'(1) && left_unrecovered_s3);

  substitute_unrecovered_right :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && !issue_item_s3.right_missing && right_word_s3.flags[PCD_FLAG_UNRECOVERED]);

  substitute_unrecovered_above :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && !issue_item_s3.above_missing && above_word_s3.flags[PCD_FLAG_UNRECOVERED]);

  substitute_unrecovered_below :
  cover property (@(posedge clk) disable iff (checks_off)
      pixel_s3 && !issue_item_s3.below_missing && below_word_s3.flags[PCD_FLAG_UNRECOVERED]);

endmodule
