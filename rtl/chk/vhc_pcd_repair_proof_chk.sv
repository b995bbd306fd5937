// Photon-counting repair order and hold proof checker

module vhc_pcd_repair_proof_chk
  import vhc_pcd_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         pileup_repair_valid,
    input pcd_cp_item_t pileup_repair_item,
    input logic         repair_stencil_valid,
    input pcd_cp_item_t repair_stencil_item
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam logic [TOTAL_W-1:0] HELD_MAX = 3;

  // A header or trailer leaves three cycles after it enters, and a pixel two cycles after the
  // next item enters
  localparam logic [TOTAL_W-1:0] FRAME_LATENCY = 3;
  localparam logic [TOTAL_W-1:0] PIXEL_LATENCY = 2;

  localparam logic [PCD_FLAGS_W-1:0] REPAIR_FLAGS = PCD_FLAGS_W'(
      (1 << PCD_FLAG_INTERPOLATED) | (1 << PCD_FLAG_UNRECOVERED));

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

  logic         [     TOTAL_W-1:0] cycle;
  logic         [     TOTAL_W-1:0] in_total;
  logic         [     TOTAL_W-1:0] out_total;
  logic         [     TOTAL_W-1:0] held;
  pcd_cp_item_t                    queue_item   [QUEUE_DEPTH];
  logic         [     TOTAL_W-1:0] queue_cycle  [QUEUE_DEPTH];
  logic         [QUEUE_ADDR_W-1:0] head_addr;
  // Only some fields of the head are compared
  // verilator lint_off UNUSEDSIGNAL
  pcd_cp_item_t                    head;
  // verilator lint_on UNUSEDSIGNAL
  logic         [     TOTAL_W-1:0] head_age;
  logic         [     TOTAL_W-1:0] next_age;
  logic                            head_frame;
  logic                            head_invalid;
  logic                            head_due;

  // Keep every item inside the unit with its arrival cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= '0;
      in_total  <= '0;
      out_total <= '0;
    end else begin
      cycle     <= cycle + 1'b1;
      in_total  <= in_total + TOTAL_W'(pileup_repair_valid);
      out_total <= out_total + TOTAL_W'(repair_stencil_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_repair_valid) begin
      queue_item[in_total[QUEUE_ADDR_W-1:0]]  <= pileup_repair_item;
      queue_cycle[in_total[QUEUE_ADDR_W-1:0]] <= cycle;
    end
  end

  assign held = in_total - out_total;
  assign head_addr = out_total[QUEUE_ADDR_W-1:0];
  assign head = queue_item[head_addr];
  assign head_age = cycle - queue_cycle[head_addr];
  assign next_age = cycle - queue_cycle[head_addr+1'b1];
  assign head_frame = head.view.kind != PCD_KIND_PIXEL;
  assign head_invalid = head.flags[PCD_FLAG_BAD] || head.flags[PCD_FLAG_SATURATED]
      || head.flags[PCD_FLAG_ORDER] || head.flags[PCD_FLAG_RANGE];

  // The oldest item is due after its fixed latency, or a pixel after the next item
  assign head_due = (held != '0) && (head_frame ? (head_age == FRAME_LATENCY)
      : ((held >= 2) && (next_age == PIXEL_LATENCY)));

  // Items leave once each, in input order
  held_bounded :
  assert property (@(posedge clk) disable iff (checks_off) held <= HELD_MAX);

  out_after_in :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid |-> held != '0);

  out_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid |-> repair_stencil_item.view == head.view
      && repair_stencil_item.data == head.data
      && repair_stencil_item.raw_count == head.raw_count
      && (repair_stencil_item.flags & ~REPAIR_FLAGS) == (head.flags & ~REPAIR_FLAGS));

  frame_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && head_frame |-> repair_stencil_item.flags == head.flags
      && repair_stencil_item.cp == head.cp);

  valid_pixel_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid && !head_frame && !head_invalid |-> repair_stencil_item.cp == head.cp
      && !repair_stencil_item.flags[PCD_FLAG_INTERPOLATED]
      && !repair_stencil_item.flags[PCD_FLAG_UNRECOVERED]);

  // A header or trailer leaves after its fixed latency whatever follows, and a pixel only after
  // the next item
  out_when_due :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid == head_due);

endmodule
