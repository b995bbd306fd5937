// Photon-counting repair order and hold proof

module pcd_repair_fv
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free items from pile-up, of any kind in any order and with any gaps
    input logic         item_valid,
    input pcd_cp_item_t item,

    // Choice of the watched item
    input logic watch_pick
);

  localparam int unsigned HELD_W = 3;
  localparam int unsigned AGE_W = 3;
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(3);

  // A header or trailer leaves three cycles after it enters, and a pixel two cycles after the
  // next item enters
  localparam logic [AGE_W-1:0] FRAME_LATENCY = AGE_W'(3);
  localparam logic [AGE_W-1:0] PIXEL_LATENCY = AGE_W'(2);

  localparam logic [PCD_FLAGS_W-1:0] REPAIR_FLAGS = PCD_FLAGS_W'(
      (1 << PCD_FLAG_INTERPOLATED) | (1 << PCD_FLAG_UNRECOVERED));

  logic                      out_valid;
  pcd_cp_item_t              out_item;

  logic                      reset_done = 1'b0;
  logic         [HELD_W-1:0] held;
  logic                      watching;
  logic                      watched_left;
  pcd_cp_item_t              watched;
  logic         [HELD_W-1:0] watched_ahead;
  logic         [ AGE_W-1:0] watched_age;
  logic                      next_seen;
  logic         [ AGE_W-1:0] next_age;
  logic                      watch_start;
  logic                      watched_out;
  logic                      watched_frame;
  logic                      watched_invalid;

  vhc_pcd_repair u_repair (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pileup_repair_valid          (item_valid),
      .pileup_repair_item           (item),
      .repair_stencil_valid         (out_valid),
      .repair_stencil_item          (out_item),
      .repair_ctrl_event_bad        (),
      .repair_ctrl_event_saturated  (),
      .repair_ctrl_event_order      (),
      .repair_ctrl_event_range      (),
      .repair_ctrl_event_unrecovered()
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
    assume (!item_valid || (item.view.kind inside {PCD_KIND_HEADER, PCD_KIND_PIXEL, PCD_KIND_TRAILER}));
  end

  // Count the items inside the unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(item_valid) - HELD_W'(out_valid);
    end
  end

  // Watch one item, its age and the age of the item after it
  assign watch_start = !watching && !watched_left && watch_pick && item_valid;
  assign watched_out = watching && out_valid && (watched_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching      <= 1'b0;
      watched_left  <= 1'b0;
      watched_ahead <= '0;
      watched_age   <= '0;
      next_seen     <= 1'b0;
      next_age      <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched       <= item;
      watched_ahead <= held - HELD_W'(out_valid);
      watched_age   <= AGE_W'(1);
      next_seen     <= 1'b0;
      next_age      <= '0;
    end else if (watched_out) begin
      watching     <= 1'b0;
      watched_left <= 1'b1;
    end else if (watching) begin
      if (out_valid) begin
        watched_ahead <= watched_ahead - 1'b1;
      end
      if (watched_age != '1) begin
        watched_age <= watched_age + 1'b1;
      end
      if (!next_seen && item_valid) begin
        next_seen <= 1'b1;
        next_age  <= AGE_W'(1);
      end else if (next_seen && (next_age != '1)) begin
        next_age <= next_age + 1'b1;
      end
    end
  end

  assign watched_frame = watched.view.kind != PCD_KIND_PIXEL;
  assign watched_invalid = watched.flags[PCD_FLAG_BAD] || watched.flags[PCD_FLAG_SATURATED]
      || watched.flags[PCD_FLAG_ORDER] || watched.flags[PCD_FLAG_RANGE];

  // Items leave once each, in input order
  always_comb begin
    if (rst_n) begin
      assert (held <= HELD_MAX);
      assert (!out_valid || (held != '0));
      assert (!watching || (watched_ahead < held));
    end
    if (rst_n && watched_out) begin
      assert (out_item.view == watched.view);
      assert (out_item.data == watched.data);
      assert (out_item.raw_count == watched.raw_count);
      assert ((out_item.flags & ~REPAIR_FLAGS) == (watched.flags & ~REPAIR_FLAGS));
      if (watched_frame) begin
        assert (out_item.flags == watched.flags);
        assert (out_item.cp == watched.cp);
      end else if (!watched_invalid) begin
        assert (out_item.cp == watched.cp);
        assert (!out_item.flags[PCD_FLAG_INTERPOLATED]);
        assert (!out_item.flags[PCD_FLAG_UNRECOVERED]);
      end
    end
  end

  // A header or trailer leaves after its fixed latency whatever follows, and a pixel only after
  // the next item
  always_comb begin
    if (rst_n && watching && watched_frame) begin
      assert (watched_age <= FRAME_LATENCY);
      assert (watched_out == (watched_age == FRAME_LATENCY));
    end
    if (rst_n && watching && !watched_frame) begin
      assert (next_age <= PIXEL_LATENCY);
      assert (watched_out == (next_seen && (next_age == PIXEL_LATENCY)));
    end
  end

  // Locate the watched item: output register, release stage, then hold slot
  // These invariants close the induction.
  logic at_output;
  logic at_release;
  logic at_slot;

  assign at_output = out_valid && (watched_ahead == '0);
  assign at_release = u_repair.release_valid_s1 && (watched_ahead == HELD_W'(out_valid));
  assign at_slot = u_repair.slot_valid
      && (watched_ahead == HELD_W'(out_valid) + HELD_W'(u_repair.release_valid_s1));

  always_comb begin
    if (rst_n) begin
      assert (held == HELD_W'(u_repair.slot_valid) + HELD_W'(u_repair.release_valid_s1)
          + HELD_W'(out_valid));
      assert (!u_repair.slot_valid || (u_repair.slot_item.view.kind != 2'd3));
    end
    if (rst_n && watching) begin
      assert (at_output || at_release || at_slot);
    end
    if (rst_n && watching && at_release) begin
      assert (u_repair.item_s1 == watched);
      assert (u_repair.invalid_s1 == (!watched_frame && watched_invalid));
      if (watched_frame) begin
        assert (watched_age == FRAME_LATENCY - 1'b1);
      end else begin
        assert (next_seen && (next_age == PIXEL_LATENCY - 1'b1));
      end
    end
    if (rst_n && watching && at_slot) begin
      assert (u_repair.slot_item == watched);
      assert (u_repair.slot_invalid == watched_invalid);
      if (watched_frame) begin
        assert (watched_age == AGE_W'(1));
      end else begin
        assert (!next_seen);
      end
    end
  end

endmodule
