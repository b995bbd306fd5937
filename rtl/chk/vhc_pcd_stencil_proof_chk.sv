// Photon-counting stencil ring ownership and order proof checker

module vhc_pcd_stencil_proof_chk
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned RING_DEPTH = 2 * MAX_ROW_LEN + PCD_RING_SPARE,
    parameter int unsigned FRAME_QUEUE_DEPTH = 2 ** $clog2(
        MAX_ROW_LEN + PCD_STENCIL_FIFO_DEPTH + 8
    ),
    localparam int unsigned COLUMN_W = $clog2(MAX_ROW_LEN),
    localparam int unsigned BANK_DEPTH = RING_DEPTH / PCD_RING_BANKS,
    localparam int unsigned BANK_W = $clog2(BANK_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic               head_pop,
    // Only the kind, column and frame of the head are read
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_entry_t head,
    // verilator lint_on UNUSEDSIGNAL

    input logic [PCD_RING_BANKS-1:0]             bank_read_s1,
    input logic [PCD_RING_BANKS-1:0][BANK_W-1:0] bank_read_address_s1,
    input logic [PCD_RING_BANKS-1:0]             bank_write_s1,
    input logic [        BANK_W-1:0]             write_address_s1,
    input logic                                  first_write_s1,
    input logic [   PCD_FIRST_W-1:0]             first_slot_s1,

    input logic               issue_valid_s1,
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_issue_t issue_item_s1,
    // verilator lint_on UNUSEDSIGNAL
    input logic               issue_valid_s3,
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_issue_t issue_item_s3
    // verilator lint_on UNUSEDSIGNAL
);

  // Items between pop and issue are bounded by the ring, the frame queue and a drain's trailer
  localparam int unsigned QUEUE_DEPTH = 2 ** $clog2(RING_DEPTH + FRAME_QUEUE_DEPTH + 16);
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TOTAL_W = 32;

  // Pixel tag: the row numbered across views, then the column
  typedef struct packed {
    logic [TOTAL_W-1:0]  row;
    logic [COLUMN_W-1:0] column;
  } tag_t;

  // Popped item as the issue must show it
  typedef struct packed {
    pcd_kind_e             kind;
    logic [PCD_GEOM_W-1:0] row;
    logic [PCD_GEOM_W-1:0] column;
    logic [PCD_GEOM_W-1:0] index;
    tag_t                  tag;
    logic [PCD_GEOM_W-1:0] row_len;
    logic [PCD_GEOM_W-1:0] num_rows;
  } popped_t;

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

  logic                        pop_pixel;
  logic                        pop_header;
  logic                        pop_row_start;
  // Only the geometry of a popped frame is kept
  // verilator lint_off UNUSEDSIGNAL
  pcd_frame_t                  head_frame;
  // verilator lint_on UNUSEDSIGNAL
  logic       [   TOTAL_W-1:0] pop_row_tag;
  logic       [PCD_GEOM_W-1:0] pop_row;
  logic       [PCD_GEOM_W-1:0] pop_index;
  tag_t                        pop_tag;
  popped_t                     popped;
  logic                        written;
  tag_t                        written_tag;
  logic                        written_kept;
  logic                        write_bank;
  tag_t                        entry_tag     [ PCD_RING_BANKS] [BANK_DEPTH];
  logic                        entry_known   [ PCD_RING_BANKS] [BANK_DEPTH];
  tag_t                        first_tag     [PCD_FIRST_SLOTS];
  logic       [   TOTAL_W-1:0] popped_total;
  logic       [   TOTAL_W-1:0] issued_total;
  popped_t                     popped_queue  [    QUEUE_DEPTH];
  popped_t                     expected;

  // Follow the rows of the popped pixels
  assign pop_pixel = head_pop && (head.kind == PCD_KIND_PIXEL);
  assign pop_header = head_pop && (head.kind == PCD_KIND_HEADER);
  assign pop_row_start = pop_pixel && (head.column == '0);
  assign head_frame = pcd_frame_t'(head.body[PCD_FRAME_W-1:0]);
  assign pop_tag = '{
          row: pop_row_start ? pop_row_tag + 1'b1 : pop_row_tag,
          column: COLUMN_W'(head.column)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_row_tag <= '0;
    end else if (pop_row_start) begin
      pop_row_tag <= pop_row_tag + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_row   <= '0;
      pop_index <= '0;
    end else if (pop_header) begin
      pop_row   <= '1;
      pop_index <= '0;
    end else if (pop_pixel) begin
      pop_index <= pop_index + 1'b1;
      if (head.column == '0) begin
        pop_row <= pop_row + 1'b1;
      end
    end
  end

  // Keep every popped item in order
  always_comb begin
    popped = '0;
    popped.kind = head.kind;
    if (head.kind == PCD_KIND_PIXEL) begin
      popped.row = (head.column == '0) ? pop_row + 1'b1 : pop_row;
      popped.column = head.column;
      popped.index = pop_index;
      popped.tag = pop_tag;
    end else begin
      popped.row_len  = head_frame.row_len;
      popped.num_rows = head_frame.num_rows;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_total <= '0;
      issued_total <= '0;
    end else begin
      popped_total <= popped_total + TOTAL_W'(head_pop);
      issued_total <= issued_total + TOTAL_W'(issue_valid_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      popped_queue[popped_total[QUEUE_ADDR_W-1:0]] <= popped;
    end
  end

  assign expected = popped_queue[issued_total[QUEUE_ADDR_W-1:0]];

  // Tag every ring entry and first pixel register with the pixel written into it
  // The entry is the one the stencil writes, so the reads below show that each finds its own
  // neighbour wherever the stencil places pixels.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else begin
      written <= pop_pixel;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_pixel) begin
      written_tag  <= pop_tag;
      written_kept <= head.column == '0 && !head.row_zero;
    end
  end

  // Two banks, so the bank written is the upper write enable
  assign write_bank = bank_write_s1[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < PCD_RING_BANKS; bank++) begin
        for (int entry = 0; entry < BANK_DEPTH; entry++) begin
          entry_known[bank][entry] <= 1'b0;
        end
      end
    end else if (written) begin
      entry_known[write_bank][write_address_s1] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (written) begin
      entry_tag[write_bank][write_address_s1] <= written_tag;
    end
    if (first_write_s1) begin
      first_tag[first_slot_s1] <= written_tag;
    end
  end

  // Follow the rows of the issued pixels
  logic                      pixel_s1;
  logic       [ TOTAL_W-1:0] issue_row_tag;
  tag_t                      issue_tag_s1;
  logic                      right_bank_s1;
  logic                      above_bank_s1;
  logic       [COLUMN_W-1:0] right_column_s1;
  tag_t                      issue_tag_s2;
  tag_t                      issue_tag_s3;
  tag_t                      above_expected;
  tag_t                      right_expected;
  logic                      first_s3;
  logic                      centre_s1;
  // Only the geometry of an issued frame is compared
  // verilator lint_off UNUSEDSIGNAL
  pcd_frame_t                frame_s1;
  // verilator lint_on UNUSEDSIGNAL

  assign pixel_s1 = issue_valid_s1 && (issue_item_s1.kind == PCD_KIND_PIXEL);
  assign issue_tag_s1 = '{
          row: (issue_item_s1.column == '0) ? issue_row_tag + 1'b1 : issue_row_tag,
          column: COLUMN_W'(issue_item_s1.column)
      };
  assign right_bank_s1 = issue_item_s1.right_bank;
  assign above_bank_s1 = !issue_item_s1.right_bank;
  assign right_column_s1 = issue_tag_s1.column + 1'b1;
  assign above_expected = '{row: issue_tag_s1.row - 1'b1, column: issue_tag_s1.column};
  assign right_expected = '{row: issue_tag_s1.row, column: right_column_s1};
  assign frame_s1 = pcd_frame_t'(issue_item_s1.body[PCD_FRAME_W-1:0]);
  assign first_s3 = issue_valid_s3 && (issue_item_s3.kind == PCD_KIND_PIXEL)
      && issue_item_s3.left_missing && !issue_item_s3.above_missing;
  assign centre_s1 = pixel_s1 && issue_item_s1.left_missing && issue_item_s1.above_missing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_row_tag <= '0;
    end else if (pixel_s1) begin
      issue_row_tag <= issue_tag_s1.row;
    end
  end

  always_ff @(posedge clk) begin
    issue_tag_s2 <= issue_tag_s1;
    issue_tag_s3 <= issue_tag_s2;
  end

  // Every popped pixel is written once, and to a first pixel register at the start of a row below
  // a view's first row
  one_write_of_each_pixel :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      bank_write_s1
  ) && (|bank_write_s1) == written);

  first_write_of_first_pixel :
  assert property (@(posedge clk) disable iff (checks_off)
      first_write_s1 == (written && written_kept));

  // Ring ownership: every read finds the neighbour that the issued pixel needs
  issue_edges_follow_place :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_s1 |-> issue_item_s1.above_missing == (issue_item_s1.row == '0)
      && issue_item_s1.left_missing == (issue_item_s1.column == '0));

  above_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_s1 && !issue_item_s1.above_missing |-> bank_read_s1[above_bank_s1]
      && entry_known[above_bank_s1][bank_read_address_s1[above_bank_s1]]
      && entry_tag[above_bank_s1][bank_read_address_s1[above_bank_s1]] == above_expected);

  right_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_s1 && !issue_item_s1.right_missing |-> bank_read_s1[right_bank_s1]
      && entry_known[right_bank_s1][bank_read_address_s1[right_bank_s1]]
      && entry_tag[right_bank_s1][bank_read_address_s1[right_bank_s1]] == right_expected);

  centre_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      centre_s1 |-> bank_read_s1[above_bank_s1]
      && entry_known[above_bank_s1][bank_read_address_s1[above_bank_s1]]
      && entry_tag[above_bank_s1][bank_read_address_s1[above_bank_s1]] == issue_tag_s1);

  first_pixel_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      first_s3 |-> first_tag[issue_item_s3.first_slot] == issue_tag_s3);

  // No bank is read and written at one entry in a cycle
  for (genvar bank = 0; bank < PCD_RING_BANKS; bank++) begin : g_collision
    no_entry_read_and_written :
    assert property (@(posedge clk) disable iff (checks_off)
        bank_read_s1[bank] && bank_write_s1[bank] |->
        bank_read_address_s1[bank] != write_address_s1);
  end

  // Items issue once each, in input order, at their own place
  issue_after_pop :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid_s1 |-> issued_total != popped_total);

  issue_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid_s1 |-> issue_item_s1.kind == expected.kind);

  pixel_issued_in_place :
  assert property (@(posedge clk) disable iff (checks_off)
      pixel_s1 |-> issue_item_s1.row == expected.row && issue_item_s1.column == expected.column
      && issue_item_s1.index == expected.index && issue_tag_s1 == expected.tag);

  frame_issued_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid_s1 && issue_item_s1.kind != PCD_KIND_PIXEL |->
      frame_s1.row_len == expected.row_len && frame_s1.num_rows == expected.num_rows);

endmodule
