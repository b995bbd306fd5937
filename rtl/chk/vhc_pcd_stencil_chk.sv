// Photon-counting stencil checker

module vhc_pcd_stencil_chk
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned RING_DEPTH = 2 * MAX_ROW_LEN + PCD_RING_SPARE,
    parameter int unsigned FIRST_SLOTS = PCD_FIRST_SLOTS,
    parameter int unsigned FRAME_QUEUE_DEPTH = 2 ** $clog2(
        MAX_ROW_LEN + PCD_STENCIL_FIFO_DEPTH + 8
    ),
    localparam int unsigned COLUMN_W = $clog2(MAX_ROW_LEN),
    localparam int unsigned RING_W = $clog2(RING_DEPTH),
    localparam int unsigned BANK_W = RING_W - 1,
    localparam int unsigned FIFO_COUNT_W = $clog2(PCD_STENCIL_FIFO_DEPTH) + 1,
    localparam int unsigned CREDIT_W = $clog2(PCD_OUT_FIFO_DEPTH + 1),
    localparam int unsigned FRAME_COUNT_W = $clog2(FRAME_QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            repair_stencil_valid,
    input pcd_cp_item_t                    repair_stencil_item,
    input logic                            fifo_push_ready,
    input logic         [FIFO_COUNT_W-1:0] fifo_count,
    input logic                            stencil_ingest_credit,

    input logic               head_valid,
    input logic               head_pop,
    // The checks read only some fields of the structures below
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_entry_t head,
    // verilator lint_on UNUSEDSIGNAL

    input logic                credit_ok,
    input logic [CREDIT_W-1:0] credit_count,
    input logic                egress_stencil_credit,

    input logic                     drain_active,
    input logic                     frame_push,
    input logic                     frame_room,
    input logic                     frame_valid,
    input logic [FRAME_COUNT_W-1:0] frame_count,
    input logic                     frame_header,
    input logic                     issue,
    input logic                     issue_pixel,
    input logic                     header_issue,
    input logic                     pop_stream,
    input logic [     COLUMN_W-1:0] issue_column,

    input logic [PCD_RING_BANKS-1:0]             bank_read_s1,
    input logic [PCD_RING_BANKS-1:0][BANK_W-1:0] bank_read_address_s1,
    input logic [PCD_RING_BANKS-1:0]             bank_write_s1,
    input logic [        BANK_W-1:0]             write_address_s1,
    input logic                                  first_write_s1,
    input logic [   PCD_FIRST_W-1:0]             first_slot_s1,

    input logic               issue_valid_s1,
    // verilator lint_off UNUSEDSIGNAL
    input pcd_stencil_issue_t issue_item_s1,
    input pcd_stencil_issue_t issue_item_s3,
    // verilator lint_on UNUSEDSIGNAL

    input logic              stencil_matrix_valid,
    input pcd_stencil_item_t stencil_matrix_item
);

  // Items in flight are bounded by the input FIFO, the frame queue, the ring and the pipeline
  localparam int unsigned QUEUE_DEPTH = 2 ** $clog2(
      PCD_STENCIL_FIFO_DEPTH + FRAME_QUEUE_DEPTH + RING_DEPTH + 32
  );
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TOTAL_W = 32;
  localparam logic [PCD_FIRST_W-1:0] FIRST_MASK = PCD_FIRST_W'(FIRST_SLOTS - 1);
  localparam int unsigned WAIT_W = 16;
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(PCD_OUT_FIFO_DEPTH);
  localparam logic [WAIT_W-1:0] DRAIN_LIMIT = WAIT_W'(MAX_ROW_LEN + 1);
  localparam logic [PCD_FLAGS_W-1:0] SUBSTITUTED_MASK = PCD_FLAGS_W'(1) << PCD_FLAG_SUBSTITUTED;
  localparam logic [TOTAL_W-1:0] FIRST_ROWS_LIVE = 2;

  // While credit B has never run out, the items not yet issued are at most a row of pixels that
  // wait for the row below, the input FIFO and the item of one more cycle
  localparam logic [TOTAL_W-1:0] OWED_LIMIT = MAX_ROW_LEN + PCD_STENCIL_FIFO_DEPTH + 1;

  // Pixel as the checker places it, with rows numbered across views and pixels laid out in the
  // ring one after another, each row of a view one even pitch after the row above it. Rows
  // below a view's first row are also numbered on their own, for the first pixel registers.
  typedef struct packed {
    logic [TOTAL_W-1:0]    global_row;
    logic [TOTAL_W-1:0]    kept_row;
    logic [RING_W-1:0]     address;
    logic [PCD_GEOM_W-1:0] row_len;
    logic [PCD_GEOM_W-1:0] row;
    logic [PCD_GEOM_W-1:0] column;
  } place_t;

  // Reads that an issued pixel must make, and the pixels it must find
  typedef struct packed {
    logic                  valid;
    logic                  above;
    logic                  right;
    logic                  centre;
    logic                  kept;
    logic [TOTAL_W-1:0]    kept_row;
    logic [TOTAL_W-1:0]    above_pixel;
    logic [RING_W-1:0]     above_address;
    logic [TOTAL_W-1:0]    right_pixel;
    logic [RING_W-1:0]     right_address;
    logic [TOTAL_W-1:0]    centre_pixel;
    logic [RING_W-1:0]     centre_address;
    logic [PCD_GEOM_W-1:0] row;
    logic [COLUMN_W-1:0]   column;
  } read_expect_t;

  // Write that a popped pixel must make
  typedef struct packed {
    logic               valid;
    logic [TOTAL_W-1:0] kept_row;
    logic [TOTAL_W-1:0] pixel;
    logic [RING_W-1:0]  address;
    logic               kept;
  } write_expect_t;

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

  logic                               push_pixel;
  logic                               push_header;
  logic                               push_trailer;
  logic                               push_row_start;
  logic          [       TOTAL_W-1:0] push_global_row;
  logic          [       TOTAL_W-1:0] push_kept_row;
  logic                               push_kept;
  logic          [        RING_W-1:0] push_address;
  logic          [        RING_W-1:0] push_pixel_address;
  logic                               push_pad;
  place_t                             push_place;
  // Only some fields of these are read
  // verilator lint_off UNUSEDSIGNAL
  pcd_context_t                       push_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                               push_view_open;
  logic          [    PCD_GEOM_W-1:0] push_next_index;
  logic          [    PCD_GEOM_W-1:0] push_next_row;
  logic          [    PCD_GEOM_W-1:0] push_next_column;
  logic          [       TOTAL_W-1:0] pushed_total;
  logic          [       TOTAL_W-1:0] pushed_pixels;
  logic          [       TOTAL_W-1:0] popped_total;
  logic          [       TOTAL_W-1:0] popped_pixels;
  logic          [       TOTAL_W-1:0] issued_pixels;
  logic          [       TOTAL_W-1:0] issued_total;
  logic          [       TOTAL_W-1:0] returned_total;
  logic          [       TOTAL_W-1:0] credited_total;
  logic          [       TOTAL_W-1:0] out_total;
  pcd_cp_item_t                       item_queue         [    QUEUE_DEPTH];
  place_t                             place_queue        [    QUEUE_DEPTH];
  pcd_cp_item_t                       expected_out;
  // Only some fields of these are read
  // verilator lint_off UNUSEDSIGNAL
  place_t                             pop_place;
  place_t                             above_place;
  // verilator lint_on UNUSEDSIGNAL
  place_t                             issue_place;
  logic          [       TOTAL_W-1:0] above_pixel;
  logic          [        RING_W-1:0] ring_ahead;
  // verilator lint_off UNUSEDSIGNAL
  place_t                             next_place;
  // verilator lint_on UNUSEDSIGNAL
  logic          [  QUEUE_ADDR_W-1:0] next_place_index;
  logic                               right_received;
  logic                               head_is_pixel;
  logic                               pop_pixel;
  write_expect_t                      write_expect_s1;
  read_expect_t                       read_expect_s1;
  read_expect_t                       read_expect_s2;
  // verilator lint_off UNUSEDSIGNAL
  read_expect_t                       read_expect_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic          [       TOTAL_W-1:0] ring_pixel         [     RING_DEPTH];
  logic          [       TOTAL_W-1:0] first_row          [PCD_FIRST_SLOTS];
  logic          [       TOTAL_W-1:0] kept_written;
  logic          [       TOTAL_W-1:0] kept_read;
  logic                               credit_never_out;
  logic          [PCD_RING_BANKS-1:0] expected_reads_s1;
  logic          [PCD_RING_BANKS-1:0] expected_writes_s1;
  logic          [        WAIT_W-1:0] drain_wait;

  // Follow the input
  assign push_pixel = repair_stencil_valid && (repair_stencil_item.view.kind == PCD_KIND_PIXEL);
  assign push_header = repair_stencil_valid && (repair_stencil_item.view.kind == PCD_KIND_HEADER);
  assign push_trailer = repair_stencil_valid && (repair_stencil_item.view.kind == PCD_KIND_TRAILER);
  assign push_row_start = push_pixel && (repair_stencil_item.view.column == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_global_row <= '1;
    end else if (push_row_start) begin
      push_global_row <= push_global_row + 1'b1;
    end
  end

  assign push_kept = push_row_start && repair_stencil_item.view.row != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_kept_row <= '1;
    end else if (push_kept) begin
      push_kept_row <= push_kept_row + 1'b1;
    end
  end

  // Lay pixels out in the ring, skipping one entry after a row of odd length
  assign push_pad = push_row_start && repair_stencil_item.view.row != '0
      && repair_stencil_item.view.row_len[0];

  always_comb begin
    push_pixel_address = push_address;
    if (push_pad) begin
      push_pixel_address = (push_address == RING_W'(RING_DEPTH - 1)) ? '0 : push_address + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_address <= '0;
    end else if (push_pixel) begin
      push_address <= (push_pixel_address == RING_W'(RING_DEPTH - 1)) ? '0
          : push_pixel_address + 1'b1;
    end
  end

  assign push_place = '{
          global_row: push_row_start ? push_global_row + 1'b1 : push_global_row,
          kept_row: push_kept ? push_kept_row + 1'b1 : push_kept_row,
          address: push_pixel_address,
          row_len: repair_stencil_item.view.row_len,
          row: repair_stencil_item.view.row,
          column: repair_stencil_item.view.column
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_view_open  <= 1'b0;
      push_next_index <= '0;
    end else if (push_header) begin
      push_view_open  <= 1'b1;
      push_next_index <= '0;
    end else if (push_trailer) begin
      push_view_open <= 1'b0;
    end else if (push_pixel) begin
      push_next_index <= push_next_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_next_row <= '0;
      push_next_column <= '0;
    end else if (push_header) begin
      push_next_row <= '0;
      push_next_column <= '0;
    end else if (push_pixel) begin
      if (repair_stencil_item.view.column == push_view.row_len - 1'b1) begin
        push_next_row <= push_next_row + 1'b1;
        push_next_column <= '0;
      end else begin
        push_next_column <= push_next_column + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_header) begin
      push_view <= repair_stencil_item.view;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total  <= '0;
      pushed_pixels <= '0;
    end else if (repair_stencil_valid) begin
      pushed_total  <= pushed_total + 1'b1;
      pushed_pixels <= pushed_pixels + TOTAL_W'(push_pixel);
    end
  end

  always_ff @(posedge clk) begin
    if (repair_stencil_valid) begin
      item_queue[pushed_total[QUEUE_ADDR_W-1:0]] <= repair_stencil_item;
    end
    if (push_pixel) begin
      place_queue[pushed_pixels[QUEUE_ADDR_W-1:0]] <= push_place;
    end
  end

  // Follow pops and issues
  assign head_is_pixel = head.kind == PCD_KIND_PIXEL;
  assign pop_pixel = head_pop && head_is_pixel;
  assign pop_place = place_queue[popped_pixels[QUEUE_ADDR_W-1:0]];
  assign issue_place = place_queue[issued_pixels[QUEUE_ADDR_W-1:0]];
  assign next_place_index = issued_pixels[QUEUE_ADDR_W-1:0] + 1'b1;
  assign next_place = place_queue[next_place_index];
  assign above_pixel = issued_pixels - TOTAL_W'(issue_place.row_len);
  assign above_place = place_queue[above_pixel[QUEUE_ADDR_W-1:0]];

  // Entries from the next output to the head pixel, when the head is a pixel
  assign ring_ahead = (pop_place.address >= issue_place.address)
      ? pop_place.address - issue_place.address
      : pop_place.address + RING_W'(RING_DEPTH) - issue_place.address;

  // The right neighbour of an issued pixel, if it was received, always arrived before the item
  // that released the issue
  assign right_received = (issued_pixels + 1'b1 < pushed_pixels)
      && (next_place.global_row == issue_place.global_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_total <= '0;
      popped_pixels <= '0;
      issued_total <= '0;
      issued_pixels <= '0;
      returned_total <= '0;
      credited_total <= '0;
      out_total <= '0;
    end else begin
      popped_total <= popped_total + TOTAL_W'(head_pop);
      popped_pixels <= popped_pixels + TOTAL_W'(pop_pixel);
      issued_total <= issued_total + TOTAL_W'(issue);
      issued_pixels <= issued_pixels + TOTAL_W'(issue_pixel);
      returned_total <= returned_total + TOTAL_W'(egress_stencil_credit);
      credited_total <= credited_total + TOTAL_W'(stencil_ingest_credit);
      out_total <= out_total + TOTAL_W'(stencil_matrix_valid);
    end
  end

  // Expect the bank accesses one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_expect_s1 <= '0;
      read_expect_s1  <= '0;
      read_expect_s2  <= '0;
      read_expect_s3  <= '0;
    end else begin
      write_expect_s1 <= '{
          valid: pop_pixel,
          kept_row: pop_place.kept_row,
          pixel: popped_pixels,
          address: pop_place.address,
          kept: pop_place.column == '0 && pop_place.row != '0
      };
      read_expect_s1 <= '{
          valid: issue_pixel,
          above: issue_place.row != '0,
          right: right_received,
          centre: issue_place.row == '0 && issue_place.column == '0,
          kept: issue_place.row != '0 && issue_place.column == '0,
          kept_row: issue_place.kept_row,
          above_pixel: above_pixel,
          above_address: above_place.address,
          right_pixel: issued_pixels + 1'b1,
          right_address: next_place.address,
          centre_pixel: issued_pixels,
          centre_address: issue_place.address,
          row: issue_place.row,
          column: COLUMN_W'(issue_place.column)
      };
      read_expect_s2 <= read_expect_s1;
      read_expect_s3 <= read_expect_s2;
    end
  end

  always_comb begin
    expected_reads_s1  = '0;
    expected_writes_s1 = '0;
    if (read_expect_s1.valid && read_expect_s1.above) begin
      expected_reads_s1[read_expect_s1.above_address[0]] = 1'b1;
    end
    if (read_expect_s1.valid && read_expect_s1.right) begin
      expected_reads_s1[read_expect_s1.right_address[0]] = 1'b1;
    end
    if (read_expect_s1.valid && read_expect_s1.centre) begin
      expected_reads_s1[read_expect_s1.centre_address[0]] = 1'b1;
    end
    if (write_expect_s1.valid) begin
      expected_writes_s1[write_expect_s1.address[0]] = 1'b1;
    end
  end

  // Tag every ring entry with the pixel written into it, and every first pixel register with
  // its row
  always_ff @(posedge clk) begin
    if (!checks_off && write_expect_s1.valid) begin
      ring_pixel[write_expect_s1.address] <= write_expect_s1.pixel;
      if (write_expect_s1.kept) begin
        first_row[(write_expect_s1.kept_row[PCD_FIRST_W-1:0] & FIRST_MASK)] <= write_expect_s1.kept_row;
      end
    end
  end

  // Count first pixel registers written and read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_written <= '0;
      kept_read <= '0;
    end else begin
      kept_written <= kept_written + TOTAL_W'(write_expect_s1.valid && write_expect_s1.kept);
      kept_read <= kept_read + TOTAL_W'(read_expect_s3.valid && read_expect_s3.kept);
    end
  end

  // Note whether credit B has run out since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_never_out <= 1'b1;
    end else if (!credit_ok) begin
      credit_never_out <= 1'b0;
    end
  end

  // Time the drain while it has credit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait <= '0;
    end else if (!drain_active) begin
      drain_wait <= '0;
    end else if (credit_ok && drain_wait != '1) begin
      drain_wait <= drain_wait + 1'b1;
    end
  end

  // Expected output in input order
  assign expected_out = item_queue[out_total[QUEUE_ADDR_W-1:0]];

  // Control known out of reset
  input_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(repair_stencil_valid));

  input_item_known :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid |-> !$isunknown(
      repair_stencil_item
  ));

  output_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(stencil_matrix_valid));

  output_item_known :
  assert property (@(posedge clk) disable iff (checks_off) stencil_matrix_valid |-> !$isunknown(
      stencil_matrix_item
  ));

  // Input keeps the framing that ingest makes
  input_kind_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid |-> repair_stencil_item.view.kind inside {PCD_KIND_HEADER, PCD_KIND_PIXEL, PCD_KIND_TRAILER});

  input_pixel_in_view :
  assert property (@(posedge clk) disable iff (checks_off)
      push_pixel || push_trailer |-> push_view_open);

  input_header_between_views :
  assert property (@(posedge clk) disable iff (checks_off) push_header |-> !push_view_open);

  input_pixel_in_raster_order :
  assert property (@(posedge clk) disable iff (checks_off) push_pixel |->
      repair_stencil_item.view.index == push_next_index
      && repair_stencil_item.view.column < push_view.row_len
      && repair_stencil_item.view.row == push_next_row
      && repair_stencil_item.view.column == push_next_column
      && repair_stencil_item.view.row < push_view.num_rows);

  input_row_len_in_range :
  assert property (@(posedge clk) disable iff (checks_off) push_header |->
      repair_stencil_item.view.row_len >= PCD_GEOM_W'(PCD_ROW_LEN_MIN)
      && repair_stencil_item.view.row_len <= PCD_GEOM_W'(MAX_ROW_LEN));

  input_pixel_view_of_header :
  assert property (@(posedge clk) disable iff (checks_off) push_pixel |->
      repair_stencil_item.view.set == push_view.set
      && repair_stencil_item.view.no_cal == push_view.no_cal
      && repair_stencil_item.view.row_len == push_view.row_len
      && repair_stencil_item.view.num_rows == push_view.num_rows);

  // Input FIFO and credit A
  push_never_refused :
  assert property (@(posedge clk) disable iff (checks_off) repair_stencil_valid |-> fifo_push_ready);

  fifo_count_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      fifo_count <= FIFO_COUNT_W'(PCD_STENCIL_FIFO_DEPTH));

  ingest_credit_per_pop :
  assert property (@(posedge clk) disable iff (checks_off) stencil_ingest_credit == $past(
      head_pop
  ));

  ingest_credits_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      credited_total <= popped_total && popped_total <= pushed_total);

  // Credit B
  credit_in_range :
  assert property (@(posedge clk) disable iff (checks_off) credit_count <= CREDITS_FULL);

  credit_ok_matches :
  assert property (@(posedge clk) disable iff (checks_off) credit_ok == (credit_count != '0));

  issue_with_credit :
  assert property (@(posedge clk) disable iff (checks_off) issue |-> credit_count != '0);

  credit_return_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      egress_stencil_credit && !issue |-> credit_count != CREDITS_FULL);

  credit_matches_issues :
  assert property (@(posedge clk) disable iff (checks_off)
      issued_total - returned_total == TOTAL_W'(CREDITS_FULL - credit_count));

  // Ring ownership
  bank_one_write :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(bank_write_s1));

  bank_writes_as_expected :
  assert property (@(posedge clk) disable iff (checks_off) bank_write_s1 == expected_writes_s1);

  bank_write_address :
  assert property (@(posedge clk) disable iff (checks_off)
      write_expect_s1.valid |-> write_address_s1 == write_expect_s1.address[RING_W-1:1]);

  first_pixel_write :
  assert property (@(posedge clk) disable iff (checks_off)
      first_write_s1 == (write_expect_s1.valid && write_expect_s1.kept));

  first_pixel_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      first_write_s1 |-> first_slot_s1 == (write_expect_s1.kept_row[PCD_FIRST_W-1:0] & FIRST_MASK));

  bank_reads_as_expected :
  assert property (@(posedge clk) disable iff (checks_off) bank_read_s1 == expected_reads_s1);

  bank_reads_distinct :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.above && read_expect_s1.right |->
      read_expect_s1.above_address[0] != read_expect_s1.right_address[0]);

  above_read_address :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.above |->
      bank_read_address_s1[read_expect_s1.above_address[0]]
      == read_expect_s1.above_address[RING_W-1:1]);

  above_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.above |->
      ring_pixel[read_expect_s1.above_address] == read_expect_s1.above_pixel);

  right_read_address :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.right |->
      bank_read_address_s1[read_expect_s1.right_address[0]]
      == read_expect_s1.right_address[RING_W-1:1]);

  right_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.right |->
      ring_pixel[read_expect_s1.right_address] == read_expect_s1.right_pixel);

  // The first output of a view reads its centre from the ring
  centre_read_address :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.centre |->
      bank_read_address_s1[read_expect_s1.centre_address[0]]
      == read_expect_s1.centre_address[RING_W-1:1]);

  centre_read_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s1.valid && read_expect_s1.centre |->
      ring_pixel[read_expect_s1.centre_address] == read_expect_s1.centre_pixel);

  // The first output of any other row reads its centre from a first pixel register
  first_pixel_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s3.valid && read_expect_s3.kept |->
      issue_item_s3.first_slot == (read_expect_s3.kept_row[PCD_FIRST_W-1:0] & FIRST_MASK)
      && first_row[issue_item_s3.first_slot] == read_expect_s3.kept_row);

  first_pixel_source :
  assert property (@(posedge clk) disable iff (checks_off)
      read_expect_s3.valid |-> issue_item_s3.left_missing == (read_expect_s3.column == '0)
      && issue_item_s3.above_missing == (read_expect_s3.row == '0));

  for (genvar bank = 0; bank < PCD_RING_BANKS; bank++) begin : g_bank_collision
    no_read_write_collision :
    assert property (@(posedge clk) disable iff (checks_off)
        bank_read_s1[bank] && bank_write_s1[bank] |->
        bank_read_address_s1[bank] != write_address_s1);
  end

  // Issue position follows the pops
  stream_issue_position :
  assert property (@(posedge clk) disable iff (checks_off)
      pop_stream |-> head.column == PCD_GEOM_W'(issue_column) && pop_place.row != '0);

  issue_place_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_valid_s1 && issue_item_s1.kind == PCD_KIND_PIXEL |->
      read_expect_s1.valid && issue_item_s1.row == read_expect_s1.row
      && issue_item_s1.column == PCD_GEOM_W'(read_expect_s1.column));

  // Items leave once each, in input order
  items_in_flight_bounded :
  assert property (@(posedge clk) disable iff (checks_off) pushed_total - out_total < QUEUE_DEPTH);

  pixels_issued_after_pop :
  assert property (@(posedge clk) disable iff (checks_off)
      issue_pixel |-> issued_pixels < popped_pixels + TOTAL_W'(pop_stream));

  output_after_input :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_matrix_valid |-> out_total != pushed_total);

  output_kind_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_matrix_valid |-> stencil_matrix_item.view.kind == expected_out.view.kind);

  output_frame_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_matrix_valid && expected_out.view.kind != PCD_KIND_PIXEL |->
      stencil_matrix_item.view.kind == expected_out.view.kind
      && stencil_matrix_item.view.set == expected_out.view.set
      && stencil_matrix_item.view.no_cal == expected_out.view.no_cal
      && stencil_matrix_item.view.row_len == expected_out.view.row_len
      && stencil_matrix_item.view.num_rows == expected_out.view.num_rows
      && stencil_matrix_item.view.status == expected_out.view.status
      && stencil_matrix_item.data == expected_out.data);

  output_frame_place_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_matrix_valid && expected_out.view.kind != PCD_KIND_PIXEL |->
      stencil_matrix_item.view.row == '0 && stencil_matrix_item.view.column == '0
      && stencil_matrix_item.view.index == '0);

  output_pixel_unchanged :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_matrix_valid && expected_out.view.kind == PCD_KIND_PIXEL |->
      stencil_matrix_item.view.set == expected_out.view.set
      && stencil_matrix_item.view.no_cal == expected_out.view.no_cal
      && stencil_matrix_item.view.row_len == expected_out.view.row_len
      && stencil_matrix_item.view.num_rows == expected_out.view.num_rows
      && stencil_matrix_item.view.row == expected_out.view.row
      && stencil_matrix_item.view.column == expected_out.view.column
      && stencil_matrix_item.view.index == expected_out.view.index
      && stencil_matrix_item.view.status == '0 && stencil_matrix_item.data == '0
      && stencil_matrix_item.raw_count == expected_out.raw_count
      && stencil_matrix_item.cp == expected_out.cp
      && (stencil_matrix_item.flags & ~SUBSTITUTED_MASK) == (expected_out.flags & ~SUBSTITUTED_MASK));

  // Frame queue
  frame_push_with_room :
  assert property (@(posedge clk) disable iff (checks_off) frame_push |-> frame_room);

  // A queued frame is owed before any later pixel, so the head must show every queued frame
  frame_head_presented :
  assert property (@(posedge clk) disable iff (checks_off) frame_count != '0 |-> frame_valid);

  // At most two first pixel registers are written and not yet read, which the rotation relies on
  first_rows_live_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      kept_written - kept_read <= FIRST_ROWS_LIVE);

  // While credit B has never run out, the owed items stay within a row and the input FIFO, so no
  // header or trailer waits for the frame queue and no first-row pixel waits for the ring
  owed_items_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      credit_never_out |-> pushed_total - issued_total <= OWED_LIMIT);

  frame_never_waits :
  assert property (@(posedge clk) disable iff (checks_off)
      credit_never_out && head_valid && !head_is_pixel |-> head_pop);

  first_row_never_waits :
  assert property (@(posedge clk) disable iff (checks_off)
      credit_never_out && head_valid && head_is_pixel && head.row_zero |-> head_pop);

  // Progress: a drain, a queued frame and the head move whenever credit allows
  drain_issues_with_credit :
  assert property (@(posedge clk) disable iff (checks_off) drain_active && credit_ok |-> issue);

  header_issues_with_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_header && !drain_active && credit_ok |-> header_issue);

  queued_trailer_issues_with_credit :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_valid && !frame_header && !drain_active && credit_ok |-> issue);

  head_pops_when_free :
  assert property (@(posedge clk) disable iff (checks_off)
      head_valid && !drain_active && !frame_valid && credit_ok |-> head_pop);

  first_row_pops_without_drain :
  assert property (@(posedge clk) disable iff (checks_off)
      head_valid && head_is_pixel && head.row_zero && !drain_active && !frame_valid |-> head_pop);

  // A first-row pixel waits only while the ring holds more than a row and the spare ahead of the
  // next output
  first_row_waits_only_for_owner :
  assert property (@(posedge clk) disable iff (checks_off)
      head_valid && head_is_pixel && head.row_zero && !head_pop |-> issued_pixels != '0
      && issued_pixels != popped_pixels && ring_ahead >= RING_W'(RING_DEPTH - MAX_ROW_LEN - 1));

  drain_bounded :
  assert property (@(posedge clk) disable iff (checks_off) drain_wait <= DRAIN_LIMIT);

endmodule
