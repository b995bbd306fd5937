// Photon-counting pixel repair checker

module vhc_pcd_repair_chk
  import vhc_pcd_pkg::*;
#(
    // A header or trailer leaves this many cycles after it enters, and a held pixel this many
    // cycles after the next item of its view enters
    parameter int unsigned PASS_LATENCY    = 3,
    parameter int unsigned RELEASE_LATENCY = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         pileup_repair_valid,
    input pcd_cp_item_t pileup_repair_item,
    input logic         repair_stencil_valid,
    input pcd_cp_item_t repair_stencil_item,
    input logic         repair_ctrl_event_bad,
    input logic         repair_ctrl_event_saturated,
    input logic         repair_ctrl_event_order,
    input logic         repair_ctrl_event_range,
    input logic         repair_ctrl_event_unrecovered,
    input logic         slot_valid,
    input logic         slot_pixel,
    input logic         release_valid_s1,
    input logic         invalid_s1,
    input logic         left_found_s1,
    input logic         right_found_s1
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned IN_FLIGHT_MAX = PASS_LATENCY;
  localparam int unsigned SINCE_RESET_W = $clog2(PASS_LATENCY + 1);
  localparam int unsigned HELD_W = 8;
  localparam logic [HELD_W-1:0] LONG_HOLD = HELD_W'(16);
  localparam int unsigned MEAN_W = PCD_CP_W + 1;
  localparam logic [PCD_FLAGS_W-1:0] CAUSE_FLAGS = PCD_FLAGS_W'(
      (1 << PCD_FLAG_BAD) | (1 << PCD_FLAG_SATURATED) | (1 << PCD_FLAG_ORDER)
      | (1 << PCD_FLAG_RANGE));
  localparam logic [PCD_FLAGS_W-1:0] REPAIR_FLAGS = PCD_FLAGS_W'(
      (1 << PCD_FLAG_INTERPOLATED) | (1 << PCD_FLAG_UNRECOVERED));

  if (IN_FLIGHT_MAX + 2 > QUEUE_DEPTH) begin : g_depth_check
    $error("vhc_pcd_repair_chk: shadow queue too small");
  end

  logic                             reset_armed;
  logic                             reset_seen;
  logic                             checks_off;
  logic         [SINCE_RESET_W-1:0] since_reset;
  logic                             past_valid;

  logic         [      TOTAL_W-1:0] in_total;
  logic         [      TOTAL_W-1:0] out_total;
  logic         [      TOTAL_W-1:0] waiting;
  logic         [      TOTAL_W-1:0] done_total;
  pcd_cp_item_t                     queue                 [QUEUE_DEPTH];
  logic         [ QUEUE_ADDR_W-1:0] head_addr;
  pcd_cp_item_t                     head;

  // The data of the neighbours is not read
  // verilator lint_off UNUSEDSIGNAL
  pcd_cp_item_t                     next;
  pcd_cp_item_t                     previous;
  // verilator lint_on UNUSEDSIGNAL
  logic                             previous_known;
  logic         [       HELD_W-1:0] held_cycles;

  // Expected result of the item leaving now
  logic                             out_pixel;
  logic                             head_invalid;
  logic                             left_ok;
  logic                             right_ok;
  pcd_cp_t                          expected_cp;
  logic                             expected_interpolated;
  logic                             expected_unrecovered;
  logic                             out_interpolated;
  logic                             out_unrecovered;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Count cycles since reset until every past value comes from after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!past_valid) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign past_valid = since_reset == SINCE_RESET_W'(PASS_LATENCY);

  // Keep the items inside the unit in a shadow queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_total <= '0;
      out_total <= '0;
      previous_known <= 1'b0;
    end else begin
      in_total  <= in_total + TOTAL_W'(pileup_repair_valid);
      out_total <= out_total + TOTAL_W'(repair_stencil_valid);
      if (repair_stencil_valid) begin
        previous_known <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_repair_valid) begin
      queue[in_total[QUEUE_ADDR_W-1:0]] <= pileup_repair_item;
    end
    if (repair_stencil_valid) begin
      previous <= head;
    end
  end

  assign waiting = in_total - out_total;
  assign done_total = out_total + TOTAL_W'(repair_stencil_valid);
  assign head_addr = out_total[QUEUE_ADDR_W-1:0];
  assign head = queue[head_addr];
  assign next = queue[head_addr+1'b1];

  // Count the cycles a pixel waits in the hold with no input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_cycles <= '0;
    end else if (slot_valid && slot_pixel && !pileup_repair_valid) begin
      if (held_cycles != '1) begin
        held_cycles <= held_cycles + 1'b1;
      end
    end else begin
      held_cycles <= '0;
    end
  end

  // Replace the head from its neighbours as the specification states
  assign out_pixel = head.view.kind == PCD_KIND_PIXEL;
  assign head_invalid = (head.flags & CAUSE_FLAGS) != '0;
  assign left_ok = previous_known && previous.view.kind == PCD_KIND_PIXEL
      && (previous.flags & CAUSE_FLAGS) == '0 && head.view.column != '0;
  assign right_ok = waiting >= 2 && next.view.kind == PCD_KIND_PIXEL
      && (next.flags & CAUSE_FLAGS) == '0 && next.view.column != '0;

  always_comb begin
    for (int b = 0; b < PCD_THRESHOLDS; b++) begin
      if (!head_invalid) begin
        expected_cp[b] = head.cp[b];
      end else if (left_ok && right_ok) begin
        expected_cp[b] = PCD_CP_W'((MEAN_W'(previous.cp[b]) + MEAN_W'(next.cp[b]) + 1'b1) >> 1);
      end else if (left_ok) begin
        expected_cp[b] = previous.cp[b];
      end else if (right_ok) begin
        expected_cp[b] = next.cp[b];
      end else begin
        expected_cp[b] = '0;
      end
    end
  end

  assign expected_interpolated = head_invalid && (left_ok || right_ok);
  assign expected_unrecovered = head_invalid && !left_ok && !right_ok;
  assign out_interpolated = repair_stencil_item.flags[PCD_FLAG_INTERPOLATED];
  assign out_unrecovered = repair_stencil_item.flags[PCD_FLAG_UNRECOVERED];

  // Control known out of reset
  valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        repair_stencil_valid,
        repair_ctrl_event_bad,
        repair_ctrl_event_saturated,
        repair_ctrl_event_order,
        repair_ctrl_event_range,
        repair_ctrl_event_unrecovered
      }
  ));

  item_known :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid |-> !$isunknown(
      repair_stencil_item
  ));

  // Items in equal items out, in order
  nothing_from_nothing :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid |-> waiting != '0);

  in_flight_bound :
  assert property (@(posedge clk) disable iff (checks_off) waiting <= IN_FLIGHT_MAX);

  order_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid |-> repair_stencil_item.view == head.view
      && repair_stencil_item.data == head.data
      && repair_stencil_item.raw_count == head.raw_count);

  frame_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && !out_pixel |-> repair_stencil_item == head);

  causes_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_pixel
      |-> (repair_stencil_item.flags & ~REPAIR_FLAGS) == (head.flags & ~REPAIR_FLAGS));

  // Headers and trailers pass at once, and a pixel waits for the next item of its view
  frame_passes :
  assert property (@(posedge clk) disable iff (checks_off || !past_valid) $past(
      pileup_repair_valid && pileup_repair_item.view.kind != PCD_KIND_PIXEL, PASS_LATENCY
  ) |-> repair_stencil_valid && repair_stencil_item == $past(
      pileup_repair_item, PASS_LATENCY
  ));

  pixel_waits_for_next_item :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_pixel |-> waiting >= 2);

  pixel_released_by_next_item :
  assert property (@(posedge clk) disable iff (checks_off || !past_valid) $past(
      pileup_repair_valid, RELEASE_LATENCY
  ) |-> done_total - $past(
      in_total, RELEASE_LATENCY
  ) < QUEUE_DEPTH);

  // Replacement from the valid row neighbours, never from repaired values
  pixel_replaced :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_pixel |-> repair_stencil_item.cp == expected_cp
      && out_interpolated == expected_interpolated && out_unrecovered == expected_unrecovered);

  // Flags agree with each other
  unrecovered_is_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_unrecovered |-> repair_stencil_item.cp == '0);

  interpolated_has_cause :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_interpolated
      |-> (repair_stencil_item.flags & CAUSE_FLAGS) != '0 && !out_unrecovered);

  cause_is_repaired :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && out_pixel && (repair_stencil_item.flags & CAUSE_FLAGS) != '0
      |-> out_interpolated || out_unrecovered);

  // One event pulse per pixel and cause
  events_match_flags :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_ctrl_event_bad == (repair_stencil_valid && out_pixel
      && repair_stencil_item.flags[PCD_FLAG_BAD])
      && repair_ctrl_event_saturated == (repair_stencil_valid && out_pixel
      && repair_stencil_item.flags[PCD_FLAG_SATURATED])
      && repair_ctrl_event_order == (repair_stencil_valid && out_pixel
      && repair_stencil_item.flags[PCD_FLAG_ORDER])
      && repair_ctrl_event_range == (repair_stencil_valid && out_pixel
      && repair_stencil_item.flags[PCD_FLAG_RANGE])
      && repair_ctrl_event_unrecovered == (repair_stencil_valid && out_pixel && out_unrecovered));

  // Cover every replacement source
  cover_left_only :
  cover property (@(posedge clk) disable iff (checks_off)
      release_valid_s1 && invalid_s1 && left_found_s1 && !right_found_s1);

  cover_right_only :
  cover property (@(posedge clk) disable iff (checks_off)
      release_valid_s1 && invalid_s1 && !left_found_s1 && right_found_s1);

  cover_both :
  cover property (@(posedge clk) disable iff (checks_off)
      release_valid_s1 && invalid_s1 && left_found_s1 && right_found_s1);

  cover_neither :
  cover property (@(posedge clk) disable iff (checks_off)
      release_valid_s1 && invalid_s1 && !left_found_s1 && !right_found_s1);

  // Cover a long hold and a trailer that leaves with the input idle
  cover_long_hold :
  cover property (@(posedge clk) disable iff (checks_off) held_cycles == LONG_HOLD);

  cover_trailer_drains :
  cover property (@(posedge clk) disable iff (checks_off)
      slot_valid && !slot_pixel && !pileup_repair_valid && waiting == 1);

endmodule
