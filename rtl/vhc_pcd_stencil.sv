// Photon-counting neighbour stencil

module vhc_pcd_stencil
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned RING_DEPTH = 2 * MAX_ROW_LEN + PCD_RING_SPARE,
    parameter int unsigned FIRST_SLOTS = PCD_FIRST_SLOTS,
    parameter int unsigned FRAME_QUEUE_DEPTH = 2 ** $clog2(MAX_ROW_LEN + PCD_STENCIL_FIFO_DEPTH + 8)
) (
    input logic clk,
    input logic rst_n,

    input  logic         repair_stencil_valid,
    input  pcd_cp_item_t repair_stencil_item,
    output logic         stencil_ingest_credit,

    output logic              stencil_matrix_valid,
    output pcd_stencil_item_t stencil_matrix_item,
    input  logic              egress_stencil_credit
);

  localparam int unsigned COLUMN_W = $clog2(MAX_ROW_LEN);
  localparam int unsigned ENTRY_W = $bits(pcd_stencil_entry_t);
  localparam int unsigned WORD_W = $bits(pcd_slot_word_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(PCD_STENCIL_FIFO_DEPTH) + 1;
  localparam int unsigned CREDIT_W = $clog2(PCD_OUT_FIFO_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(PCD_OUT_FIFO_DEPTH);

  // Pixel ring, split by address parity into two banks
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned BANK_DEPTH = RING_DEPTH / PCD_RING_BANKS;
  localparam int unsigned BANK_W = $clog2(BANK_DEPTH);
  localparam logic [RING_W-1:0] RING_LAST = RING_W'(RING_DEPTH - 1);
  localparam logic [RING_W:0] RING_SPAN = (RING_W + 1)'(RING_DEPTH);
  localparam logic [PCD_FIRST_W-1:0] FIRST_MASK = PCD_FIRST_W'(FIRST_SLOTS - 1);

  // Frame queue
  localparam int unsigned FRAME_W = $bits(pcd_queued_frame_t);
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAME_QUEUE_DEPTH) + 1;

  if (MAX_ROW_LEN < 2 || MAX_ROW_LEN != 2 ** COLUMN_W) begin : g_row_len_check
    $error("vhc_pcd_stencil: MAX_ROW_LEN must be a power of two, at least 2");
  end

  if (FIRST_SLOTS < 2 || FIRST_SLOTS > PCD_FIRST_SLOTS || (FIRST_SLOTS & (FIRST_SLOTS - 1)) != 0)
  begin : g_first_slots_check
    $error("vhc_pcd_stencil: FIRST_SLOTS must be a power of two from 2 to PCD_FIRST_SLOTS");
  end

  // Two rows of even pitch must fit with room for one more entry
  if (RING_DEPTH % 2 != 0 || RING_DEPTH < 2 * MAX_ROW_LEN + 2) begin : g_ring_depth_check
    $error("vhc_pcd_stencil: RING_DEPTH must be even and at least 2 x MAX_ROW_LEN + 2");
  end

  // Ring position, with a lap bit so that two positions less than a ring apart can be compared
  typedef struct packed {
    logic              lap;
    logic [RING_W-1:0] address;
  } position_t;

  // Step a position by one entry
  function automatic position_t position_next(input position_t position);
    position_t next;
    if (position.address == RING_LAST) begin
      next = '{lap: !position.lap, address: '0};
    end else begin
      next = '{lap: position.lap, address: position.address + 1'b1};
    end
    return next;
  endfunction

  // Step an address back by a row pitch
  function automatic logic [RING_W-1:0] address_back(input logic [RING_W-1:0] address,
                                                     input logic [RING_W-1:0] pitch);
    return (address >= pitch) ? address - pitch : address + RING_W'(RING_DEPTH) - pitch;
  endfunction

  // Step a position back by a row pitch
  function automatic position_t position_back(input position_t position,
                                              input logic [RING_W-1:0] pitch);
    position_t back;
    back.lap = (position.address >= pitch) ? position.lap : !position.lap;
    back.address = address_back(position.address, pitch);
    return back;
  endfunction

  // Entries from the earlier position to the later one
  function automatic logic [RING_W:0] position_distance(input position_t later,
                                                        input position_t earlier);
    logic [RING_W:0] distance;
    if (later.lap == earlier.lap) begin
      distance = {1'b0, later.address} - {1'b0, earlier.address};
    end else begin
      distance = {1'b0, later.address} + RING_SPAN - {1'b0, earlier.address};
    end
    return distance;
  endfunction

  // Input FIFO
  pcd_slot_word_t                                      push_word;
  pcd_frame_t                                          push_frame;
  pcd_stencil_entry_t                                  push_entry;
  logic                                                head_valid;
  logic               [       ENTRY_W-1:0]             head_bits;
  pcd_stencil_entry_t                                  head;
  pcd_slot_word_t                                      head_word;
  logic                                                head_header;
  logic                                                head_trailer;
  logic                                                head_pixel;
  logic                                                head_column_zero;
  logic                                                head_first_kept;

  // Pop decision
  logic                                                credit_ok;
  position_t                                           free_position;
  logic                                                ring_room;
  logic                                                trailer_direct;
  logic                                                pop_allowed;
  logic                                                head_pop;
  logic                                                pop_header;
  logic                                                pop_trailer;
  logic                                                pop_pixel;
  logic                                                pop_stream;
  position_t                                           write_position;
  logic               [   PCD_FIRST_W-1:0]             write_first_slot;

  // Issue decision
  logic                                                drain_issue;
  logic                                                drain_pixel;
  logic                                                drain_trailer;
  logic                                                header_issue;
  logic                                                frame_load;
  logic                                                frame_now;
  logic                                                frame_now_pixel;
  logic                                                frame_now_trailer;
  logic                                                drain_start;
  logic                                                trailer_now;
  logic                                                trailer_now_pixel;
  logic                                                trailer_now_trailer;
  logic                                                issue_pixel;
  logic                                                issue_trailer;
  logic                                                issue;
  logic                                                issue_last_drained;
  logic                                                issue_row_start;
  logic                                                issue_column_last;
  logic                                                issue_pad;
  logic                                                issue_first_kept;
  position_t                                           issue_centre_position;
  logic               [        RING_W-1:0]             issue_above_address;
  logic                                                issue_upper_read;
  logic               [        RING_W-1:0]             issue_upper_address;
  position_t                                           issue_right_position;
  logic               [   PCD_FIRST_W-1:0]             issue_first_slot;
  pcd_stencil_issue_t                                  issue_item;

  // Pop side state
  position_t                                           pop_position;
  logic               [   PCD_FIRST_W-1:0]             pop_first_slot;
  logic               [    PCD_GEOM_W-1:0]             view_drain_count;

  // Frame queue
  logic                                                frame_push;
  pcd_queued_frame_t                                   frame_entry;
  logic                                                frame_room;
  logic                                                frame_valid;
  logic               [       FRAME_W-1:0]             frame_bits;
  pcd_queued_frame_t                                   frame_head;
  logic                                                frame_header;
  logic                                                frame_trailer;
  logic                                                frame_last;
  logic                                                frame_take;
  logic               [ FRAME_COUNT_W-1:0]             frame_count;

  // Drain state
  logic                                                drain_active;
  logic               [    PCD_GEOM_W-1:0]             drain_remaining;
  pcd_frame_t                                          drain_frame;

  // Issue side state
  logic               [      COLUMN_W-1:0]             issue_column;
  logic               [      COLUMN_W-1:0]             issue_last_column;
  logic               [    PCD_GEOM_W-1:0]             issue_row;
  logic               [    PCD_GEOM_W-1:0]             issue_index;
  logic                                                issue_row_zero;
  position_t                                           issue_position;
  logic               [        RING_W-1:0]             header_pitch;
  logic               [        RING_W-1:0]             issue_pitch;
  logic                                                issue_odd;
  logic               [   PCD_FIRST_W-1:0]             issue_first_last;
  logic               [      CREDIT_W-1:0]             credit_count;

  // Bank ports, stage s1
  logic               [PCD_RING_BANKS-1:0]             bank_read_s1;
  logic               [PCD_RING_BANKS-1:0]             bank_write_s1;
  logic               [PCD_RING_BANKS-1:0][BANK_W-1:0] bank_read_address_s1;
  logic               [        BANK_W-1:0]             write_address_s1;
  pcd_slot_word_t                                      write_word_s1;
  logic                                                first_write_s1;
  logic               [   PCD_FIRST_W-1:0]             first_slot_s1;

  // Issued items, stages s1 to s3
  logic                                                issue_valid_s1;
  logic                                                issue_valid_s2;
  logic                                                issue_valid_s3;
  pcd_stencil_issue_t                                  issue_item_s1;
  pcd_stencil_issue_t                                  issue_item_s2;
  pcd_stencil_issue_t                                  issue_item_s3;
  pcd_slot_word_t     [PCD_RING_BANKS-1:0]             bank_word_s3;

  // The bound checker reads the FIFO's ready and count
  // verilator lint_off UNUSEDSIGNAL
  logic                                                fifo_push_ready;
  logic               [  FIFO_COUNT_W-1:0]             fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Pack the entry and work out the drain of a view that ends after this pixel
  always_comb begin
    push_frame = '{
        kind: repair_stencil_item.view.kind,
        set: repair_stencil_item.view.set,
        no_cal: repair_stencil_item.view.no_cal,
        row_len: repair_stencil_item.view.row_len,
        num_rows: repair_stencil_item.view.num_rows,
        status: repair_stencil_item.view.status,
        data: repair_stencil_item.data
    };
    push_word = '{
        flags: repair_stencil_item.flags,
        raw_count: repair_stencil_item.raw_count,
        cp: repair_stencil_item.cp
    };

    push_entry = '0;
    push_entry.kind = repair_stencil_item.view.kind;
    push_entry.column = repair_stencil_item.view.column;
    push_entry.row_zero = repair_stencil_item.view.row == '0;
    push_entry.pad = !push_entry.row_zero && repair_stencil_item.view.column == '0
        && repair_stencil_item.view.row_len[0];
    push_entry.drain_count = push_entry.row_zero ? repair_stencil_item.view.column + 1'b1
        : repair_stencil_item.view.row_len;
    if (repair_stencil_item.view.kind == PCD_KIND_PIXEL) begin
      push_entry.body = PCD_BODY_W'(push_word);
    end else begin
      push_entry.body = PCD_BODY_W'(push_frame);
    end
  end

  // Queue items from repair
  // Credit A keeps the FIFO from filling, so a push is never refused.
  vhc_fifo #(
      .DEPTH  (PCD_STENCIL_FIFO_DEPTH),
      .WIDTH  (ENTRY_W),
      .USE_RAM(1'b1)
  ) u_input_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(repair_stencil_valid),
      .push_ready(fifo_push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head_bits),
      .count     (fifo_count)
  );

  // Classify the head
  assign head = pcd_stencil_entry_t'(head_bits);
  assign head_word = pcd_slot_word_t'(head.body[WORD_W-1:0]);
  assign head_header = head.kind == PCD_KIND_HEADER;
  assign head_trailer = head.kind == PCD_KIND_TRAILER;
  assign head_pixel = !head_header && !head_trailer;
  assign head_column_zero = head.column == '0;
  assign head_first_kept = head_column_zero && !head.row_zero;

  // Decide the pop
  // A header or trailer waits in the frame queue while issues are owed before it, so the
  // pixels of a later view's first row still pop. Such a pixel overwrites the entry one ring
  // before it. Every output not yet issued reads at or after the above neighbour of the next
  // output, so the entry is free once it lies before that one. Any other pixel issues, so it
  // waits for everything queued before it.
  assign credit_ok = credit_count != '0;
  assign free_position = position_back(issue_position, issue_pitch);
  assign ring_room = position_distance(pop_position, free_position) < RING_SPAN;

  always_comb begin
    if (head_header) begin
      pop_allowed = frame_room;
    end else if (head_trailer) begin
      pop_allowed = trailer_direct || frame_room;
    end else if (head.row_zero) begin
      pop_allowed = ring_room;
    end else begin
      pop_allowed = !drain_active && !frame_valid && credit_ok;
    end
  end

  assign head_pop = head_valid && pop_allowed;
  assign pop_header = head_pop && head_header;
  assign pop_trailer = head_pop && head_trailer;
  assign pop_pixel = head_pop && head_pixel;
  assign pop_stream = pop_pixel && !head.row_zero;

  // Place the popped pixel, one entry on past the last row of odd length
  // The first pixel of a row below a view's first row takes the next register. It pops and
  // issues only with nothing owed, so at most two registers wait to be read.
  assign write_position = head.pad ? position_next(pop_position) : pop_position;
  assign write_first_slot = head_first_kept ? (pop_first_slot + 1'b1) & FIRST_MASK : pop_first_slot;

  // Decide the issue
  // The drain goes first, then the frames queued behind it in order. A trailer starts its drain
  // and issues its first item, or itself for an empty drain, in the cycle that it pops with
  // nothing queued or reaches the head of the frame queue with no drain running, so a view
  // boundary costs no cycle.
  assign frame_head = pcd_queued_frame_t'(frame_bits);
  assign frame_header = frame_valid && !frame_head.trailer;
  assign frame_trailer = frame_valid && frame_head.trailer;
  assign frame_last = frame_count == FRAME_COUNT_W'(1);

  assign drain_issue = drain_active && credit_ok;
  assign drain_pixel = drain_issue && (drain_remaining != '0);
  assign drain_trailer = drain_issue && (drain_remaining == '0);
  assign header_issue = frame_header && !drain_active && credit_ok;
  assign frame_load = frame_trailer && !drain_active;
  assign frame_take = header_issue || frame_load;
  assign frame_now = frame_load && credit_ok;
  assign frame_now_pixel = frame_now && !frame_head.drain_empty;
  assign frame_now_trailer = frame_now && frame_head.drain_empty;

  assign trailer_direct = !drain_active && (!frame_valid || (frame_last && header_issue));
  assign drain_start = pop_trailer && trailer_direct;
  assign trailer_now = drain_start && !frame_valid && credit_ok;
  assign trailer_now_pixel = trailer_now && (view_drain_count != '0);
  assign trailer_now_trailer = trailer_now && (view_drain_count == '0);

  assign issue_pixel = pop_stream || drain_pixel || trailer_now_pixel || frame_now_pixel;
  assign issue_trailer = drain_trailer || trailer_now_trailer || frame_now_trailer;
  assign issue = issue_pixel || issue_trailer || header_issue;

  // Mark the last drained pixel, whose right neighbour was never received
  assign issue_last_drained = (drain_pixel && (drain_remaining == PCD_GEOM_W'(1)))
      || (trailer_now_pixel && (view_drain_count == PCD_GEOM_W'(1)))
      || (frame_now_pixel && frame_head.drain_single);

  // Build the issued item at the issue position
  // Rows of a view lie one even pitch apart, so the above and right neighbours are in different
  // banks. A row's first output needs its centre from the above neighbour's bank as well. A
  // view's first row has no above neighbour, so its centre is read through that port, and below
  // it the centre comes from a first pixel register.
  assign issue_row_start = issue_column == '0;
  assign issue_column_last = issue_column == issue_last_column;
  assign issue_pad = issue_row_start && !issue_row_zero && issue_odd;
  assign issue_first_kept = issue_row_start && !issue_row_zero;
  assign issue_centre_position = issue_pad ? position_next(issue_position) : issue_position;
  assign issue_above_address = address_back(issue_centre_position.address, issue_pitch);
  assign issue_right_position = position_next(issue_centre_position);
  assign issue_upper_read = !issue_row_zero || issue_row_start;
  assign issue_upper_address = issue_row_zero ? issue_position.address : issue_above_address;
  assign issue_first_slot = issue_first_kept ? (issue_first_last + 1'b1) & FIRST_MASK
      : issue_first_last;

  always_comb begin
    issue_item = '0;
    if (header_issue) begin
      issue_item.kind = PCD_KIND_HEADER;
    end else if (issue_trailer) begin
      issue_item.kind = PCD_KIND_TRAILER;
    end else begin
      issue_item.kind = PCD_KIND_PIXEL;
    end
    issue_item.row = issue_row;
    issue_item.column = PCD_GEOM_W'(issue_column);
    issue_item.index = issue_index;
    issue_item.right_bank = issue_right_position.address[0];
    issue_item.first_slot = issue_first_slot;
    issue_item.left_missing = issue_row_start;
    issue_item.right_missing = issue_column_last || issue_last_drained;
    issue_item.above_missing = issue_row_zero;
    issue_item.below_missing = !pop_stream;
    if (header_issue || frame_now_trailer) begin
      issue_item.body = PCD_BODY_W'(frame_head.frame);
    end else if (drain_trailer) begin
      issue_item.body = PCD_BODY_W'(drain_frame);
    end else begin
      issue_item.body = head.body;
    end
  end

  // Return credit A
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stencil_ingest_credit <= 1'b0;
    end else begin
      stencil_ingest_credit <= head_pop;
    end
  end

  // Count credit B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= CREDITS_FULL;
    end else if (issue && !egress_stencil_credit) begin
      credit_count <= credit_count - 1'b1;
    end else if (!issue && egress_stencil_credit) begin
      credit_count <= credit_count + 1'b1;
    end
  end

  // Track the ring and the rows on the pop side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_position <= '0;
    end else if (pop_pixel) begin
      pop_position <= position_next(write_position);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_first_slot <= FIRST_MASK;
    end else if (pop_pixel && head_first_kept) begin
      pop_first_slot <= write_first_slot;
    end
  end

  // Keep the drain of the view being popped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_drain_count <= '0;
    end else if (pop_header) begin
      view_drain_count <= '0;
    end else if (pop_pixel) begin
      view_drain_count <= head.drain_count;
    end
  end

  // Queue headers and trailers that pop while issues are owed before them
  assign frame_push = pop_header || (pop_trailer && !trailer_direct);
  assign frame_entry = '{
          trailer: head_trailer,
          drain_empty: view_drain_count == '0,
          drain_single: view_drain_count == PCD_GEOM_W'(1),
          drain_count: view_drain_count,
          frame: pcd_frame_t'(head.body[PCD_FRAME_W-1:0])
      };

  vhc_pcd_stencil_frame_queue #(
      .DEPTH(FRAME_QUEUE_DEPTH),
      .WIDTH(FRAME_W)
  ) u_frame_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(frame_push),
      .push_ready(frame_room),
      .push_data (frame_entry),
      .pop_valid (frame_valid),
      .pop_ready (frame_take),
      .pop_data  (frame_bits),
      .count     (frame_count)
  );

  // Run the drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
    end else if ((drain_start && !trailer_now_trailer) || (frame_load && !frame_now_trailer)) begin
      drain_active <= 1'b1;
    end else if (drain_trailer) begin
      drain_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_remaining <= '0;
    end else if (drain_start) begin
      drain_remaining <= view_drain_count - PCD_GEOM_W'(trailer_now_pixel);
    end else if (frame_load) begin
      drain_remaining <= frame_head.drain_count - PCD_GEOM_W'(frame_now_pixel);
    end else if (drain_pixel) begin
      drain_remaining <= drain_remaining - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_start) begin
      drain_frame <= pcd_frame_t'(head.body[PCD_FRAME_W-1:0]);
    end else if (frame_load) begin
      drain_frame <= frame_head.frame;
    end
  end

  // Advance the issue position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_column <= '0;
      issue_row <= '0;
      issue_index <= '0;
      issue_row_zero <= 1'b1;
    end else if (header_issue) begin
      issue_column <= '0;
      issue_row <= '0;
      issue_index <= '0;
      issue_row_zero <= 1'b1;
    end else if (issue_pixel) begin
      issue_index <= issue_index + 1'b1;
      if (issue_column_last) begin
        issue_column <= '0;
        issue_row <= issue_row + 1'b1;
        issue_row_zero <= 1'b0;
      end else begin
        issue_column <= issue_column + 1'b1;
      end
    end else if (issue_trailer) begin
      // Close a short last row, so the first row of a later view sees it finished
      issue_column <= '0;
    end
  end

  // Take the geometry of the view at its header
  // An odd row is padded to an even pitch.
  assign header_pitch = RING_W'(frame_head.frame.row_len) + RING_W'(frame_head.frame.row_len[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_last_column <= COLUMN_W'(MAX_ROW_LEN - 1);
      issue_pitch <= '0;
      issue_odd <= 1'b0;
    end else if (header_issue) begin
      issue_last_column <= COLUMN_W'(frame_head.frame.row_len - 1'b1);
      issue_pitch <= header_pitch;
      issue_odd <= frame_head.frame.row_len[0];
    end
  end

  // Track the ring and the rows on the issue side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_position <= '0;
    end else if (issue_pixel) begin
      issue_position <= issue_right_position;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_first_last <= FIRST_MASK;
    end else if (issue_pixel && issue_first_kept) begin
      issue_first_last <= issue_first_slot;
    end
  end

  // Register the bank ports
  // The popped pixel is written, and the issued pixel reads its above neighbour, or its own
  // centre, from one bank and its right neighbour from the other, so no bank sees two reads or
  // two writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_s1   <= '0;
      bank_write_s1  <= '0;
      first_write_s1 <= 1'b0;
    end else begin
      for (int bank = 0; bank < PCD_RING_BANKS; bank++) begin
        bank_read_s1[bank] <= issue_pixel
            && ((issue_upper_read && issue_upper_address[0] == 1'(bank))
            || (!issue_item.right_missing && issue_right_position.address[0] == 1'(bank)));
        bank_write_s1[bank] <= pop_pixel && (write_position.address[0] == 1'(bank));
      end
      first_write_s1 <= pop_pixel && head_first_kept;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pixel) begin
      for (int bank = 0; bank < PCD_RING_BANKS; bank++) begin
        bank_read_address_s1[bank] <= (issue_upper_address[0] == 1'(bank))
            ? issue_upper_address[RING_W-1:1] : issue_right_position.address[RING_W-1:1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_pixel) begin
      write_address_s1 <= write_position.address[RING_W-1:1];
      write_word_s1    <= head_word;
      first_slot_s1    <= write_first_slot;
    end
  end

  // Store pixels in the ring
  for (genvar bank = 0; bank < PCD_RING_BANKS; bank++) begin : g_bank
    logic [WORD_W-1:0] read_data;

    vhc_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (bank_read_s1[bank]),
        .raddr(bank_read_address_s1[bank]),
        .rdata(read_data),
        .we   (bank_write_s1[bank]),
        .waddr(write_address_s1),
        .wdata(write_word_s1)
    );

    assign bank_word_s3[bank] = pcd_slot_word_t'(read_data);
  end

  // Carry issued items over the bank read latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      issue_valid_s2 <= 1'b0;
      issue_valid_s3 <= 1'b0;
    end else begin
      issue_valid_s1 <= issue;
      issue_valid_s2 <= issue_valid_s1;
      issue_valid_s3 <= issue_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_item_s1 <= issue_item;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s1) begin
      issue_item_s2 <= issue_item_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s2) begin
      issue_item_s3 <= issue_item_s2;
    end
  end

  // Form the window and the sums
  vhc_pcd_stencil_window u_window (
      .clk                 (clk),
      .rst_n               (rst_n),
      .first_write_s1      (first_write_s1),
      .first_slot_s1       (first_slot_s1),
      .first_word_s1       (write_word_s1),
      .issue_valid_s3      (issue_valid_s3),
      .issue_item_s3       (issue_item_s3),
      .bank_word_s3        (bank_word_s3),
      .stencil_matrix_valid(stencil_matrix_valid),
      .stencil_matrix_item (stencil_matrix_item)
  );

endmodule
