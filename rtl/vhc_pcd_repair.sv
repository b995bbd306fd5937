// Photon-counting pixel repair

module vhc_pcd_repair
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         pileup_repair_valid,
    input pcd_cp_item_t pileup_repair_item,

    output logic         repair_stencil_valid,
    output pcd_cp_item_t repair_stencil_item,

    output logic repair_ctrl_event_bad,
    output logic repair_ctrl_event_saturated,
    output logic repair_ctrl_event_order,
    output logic repair_ctrl_event_range,
    output logic repair_ctrl_event_unrecovered
);

  localparam int unsigned MEAN_W = PCD_CP_W + 1;

  logic               in_pixel;
  logic               in_invalid;
  logic               in_follows;

  // Hold slot: the last item that arrived, with its left neighbour
  logic               slot_valid;
  pcd_cp_item_t       slot_item;
  logic               slot_pixel;
  logic               slot_invalid;
  logic               slot_left_found;
  pcd_cp_t            slot_left_cp;
  logic               slot_release;

  // Stage s1: the released item with both neighbours
  logic               release_valid_s1;
  pcd_cp_item_t       item_s1;
  logic               pixel_s1;
  logic               invalid_s1;
  logic               left_found_s1;
  pcd_cp_t            left_cp_s1;
  logic               right_found_s1;
  logic         [1:0] found_s1;
  pcd_cp_t            right_cp_s1;
  pcd_cp_t            replacement_s1;
  logic               interpolated_s1;
  logic               unrecovered_s1;
  pcd_cp_item_t       out_item_s1;

  // Classify the arriving item
  assign in_pixel = pileup_repair_valid && pileup_repair_item.view.kind == PCD_KIND_PIXEL;
  assign in_invalid = pileup_repair_item.flags[PCD_FLAG_BAD]
      || pileup_repair_item.flags[PCD_FLAG_SATURATED]
      || pileup_repair_item.flags[PCD_FLAG_ORDER]
      || pileup_repair_item.flags[PCD_FLAG_RANGE];

  // Column 0 starts a row, so any other pixel is the right neighbour of the pixel before it
  assign in_follows = in_pixel && pileup_repair_item.view.column != '0;

  // Release a pixel when the next item arrives, anything else after one cycle
  assign slot_pixel = slot_item.view.kind == PCD_KIND_PIXEL;
  assign slot_release = slot_valid && (!slot_pixel || pileup_repair_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else if (pileup_repair_valid) begin
      slot_valid <= 1'b1;
    end else if (slot_release) begin
      slot_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_repair_valid) begin
      slot_item <= pileup_repair_item;
      slot_invalid <= in_invalid;
      slot_left_found <= slot_valid && slot_pixel && !slot_invalid && in_follows;
      slot_left_cp <= slot_item.cp;
    end
  end

  // Register the released item and its right neighbour
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_s1 <= 1'b0;
    end else begin
      release_valid_s1 <= slot_release;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_release) begin
      item_s1 <= slot_item;
      invalid_s1 <= slot_pixel && slot_invalid;
      left_found_s1 <= slot_left_found;
      left_cp_s1 <= slot_left_cp;
      right_found_s1 <= slot_pixel && in_follows && !in_invalid;
      right_cp_s1 <= pileup_repair_item.cp;
    end
  end

  // Replace from the valid neighbours
  assign pixel_s1 = item_s1.view.kind == PCD_KIND_PIXEL;

  assign found_s1 = {left_found_s1, right_found_s1};

  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_threshold
    // The halving drops the low bit of the sum
    // verilator lint_off UNUSEDSIGNAL
    logic [MEAN_W-1:0] sum;
    // verilator lint_on UNUSEDSIGNAL

    assign sum = MEAN_W'(left_cp_s1[b]) + MEAN_W'(right_cp_s1[b]) + MEAN_W'(1);

    always_comb begin
      case (found_s1)
        2'b11:   replacement_s1[b] = sum[MEAN_W-1:1];
        2'b10:   replacement_s1[b] = left_cp_s1[b];
        2'b01:   replacement_s1[b] = right_cp_s1[b];
        default: replacement_s1[b] = '0;
      endcase
    end
  end

  assign interpolated_s1 = invalid_s1 && (left_found_s1 || right_found_s1);
  assign unrecovered_s1  = invalid_s1 && !left_found_s1 && !right_found_s1;

  always_comb begin
    out_item_s1 = item_s1;
    if (invalid_s1) begin
      out_item_s1.cp = replacement_s1;
    end
    if (pixel_s1) begin
      out_item_s1.flags[PCD_FLAG_INTERPOLATED] = interpolated_s1;
      out_item_s1.flags[PCD_FLAG_UNRECOVERED]  = unrecovered_s1;
    end
  end

  // Register the outputs and count each cause once per pixel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_stencil_valid <= 1'b0;
      repair_ctrl_event_bad <= 1'b0;
      repair_ctrl_event_saturated <= 1'b0;
      repair_ctrl_event_order <= 1'b0;
      repair_ctrl_event_range <= 1'b0;
      repair_ctrl_event_unrecovered <= 1'b0;
    end else begin
      repair_stencil_valid <= release_valid_s1;
      repair_ctrl_event_bad <= release_valid_s1 && pixel_s1 && item_s1.flags[PCD_FLAG_BAD];
      repair_ctrl_event_saturated <= release_valid_s1 && pixel_s1
          && item_s1.flags[PCD_FLAG_SATURATED];
      repair_ctrl_event_order <= release_valid_s1 && pixel_s1 && item_s1.flags[PCD_FLAG_ORDER];
      repair_ctrl_event_range <= release_valid_s1 && pixel_s1 && item_s1.flags[PCD_FLAG_RANGE];
      repair_ctrl_event_unrecovered <= release_valid_s1 && unrecovered_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (release_valid_s1) begin
      repair_stencil_item <= out_item_s1;
    end
  end

endmodule
