// Photon-counting stencil ring ownership and order proof

module pcd_stencil_fv
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free views at the head of the input FIFO, with any gaps and any geometry
    input logic                       offer,
    input pcd_kind_e                  offer_kind,
    input logic      [PCD_GEOM_W-1:0] offer_row_len,
    input logic      [PCD_GEOM_W-1:0] offer_num_rows,

    // Choice of the watched item
    input logic watch_pick
);

  // The smallest ring for the row length, so that it wraps within the proof's depth. Rows of two
  // pixels let first rows run far enough ahead to fill the ring, and rows of up to four include
  // odd rows, which are padded. Two first pixel registers, the fewest the rotation allows, are
  // reused as early as it allows. In a frame queue of eight entries, frames reach the RAM behind
  // its four head registers within the depth.
`ifdef STENCIL_SMALL_RING
  localparam int unsigned MAX_ROW_LEN = 2;
`else
  localparam int unsigned MAX_ROW_LEN = 4;
`endif
  localparam int unsigned FIRST_SLOTS = 2;
  localparam int unsigned FRAME_QUEUE_DEPTH = 8;
  localparam int unsigned RING_DEPTH = 2 * MAX_ROW_LEN + 2;
  localparam int unsigned BANK_DEPTH = RING_DEPTH / PCD_RING_BANKS;
  localparam int unsigned BANK_W = $clog2(BANK_DEPTH);
  localparam int unsigned COLUMN_W = $clog2(MAX_ROW_LEN);
  localparam int unsigned TAG_ROW_W = 4;
  localparam int unsigned HELD_W = 8;

  // Pixel tag in the raw count: the row numbered across views, then the column
  // Sixteen rows are more than the proof's depth reaches, so the row number never wraps onto a
  // row that the ring still holds.
  typedef struct packed {
    logic [TAG_ROW_W-1:0] row;
    logic [COLUMN_W-1:0]  column;
  } tag_t;

  logic                               out_valid;
  pcd_stencil_item_t                  out_item;

  logic                               reset_done = 1'b0;
  logic                               out_of_reset;

  // Views as the harness frames them
  logic                               view_open;
  logic              [PCD_GEOM_W-1:0] view_row_len;
  logic              [PCD_GEOM_W-1:0] view_num_rows;
  logic              [PCD_GEOM_W-1:0] next_row;
  logic              [PCD_GEOM_W-1:0] next_column;
  logic              [PCD_GEOM_W-1:0] next_index;
  logic              [ TAG_ROW_W-1:0] row_tag;
  tag_t                               next_tag;

  // Head of the input FIFO
  logic                               head_held;
  pcd_cp_item_t                       held_item;
  pcd_cp_item_t                       head_item;
  pcd_cp_item_t                       offer_item;
  logic                               head_valid;
  logic                               pop;
  logic                               pop_header;
  logic                               pop_pixel;
  logic                               pop_trailer;

  // The input FIFO is cut loose, and its head is driven here as the next item of a framed
  // stream that arrives after any gap. The FIFO's room and the FIFO module's order are proved
  // separately. Credit B is cut loose as well, so issues stall in any cycle.
  vhc_pcd_stencil #(
      .MAX_ROW_LEN      (MAX_ROW_LEN),
      .RING_DEPTH       (RING_DEPTH),
      .FIRST_SLOTS      (FIRST_SLOTS),
      .FRAME_QUEUE_DEPTH(FRAME_QUEUE_DEPTH)
  ) u_stencil (
      .clk                  (clk),
      .rst_n                (rst_n),
      .repair_stencil_valid (1'b0),
      .repair_stencil_item  (head_item),
      .stencil_ingest_credit(),
      .stencil_matrix_valid (out_valid),
      .stencil_matrix_item  (out_item),
      .egress_stencil_credit(1'b0)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    out_of_reset <= rst_n;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Build the offered item as ingest frames it
  // A view is a header, pixels in raster order within ROW_LEN x NUM_ROWS, and a trailer that
  // can come after any pixel. Every pixel carries its tag in its raw count. The other data
  // fields are zero, because no control decision reads them.
  assign next_tag = '{
          row: (next_column == '0) ? row_tag + 1'b1 : row_tag,
          column: COLUMN_W'(next_column)
      };

  always_comb begin
    offer_item = '0;
    offer_item.view.kind = offer_kind;
    if (offer_kind == PCD_KIND_HEADER) begin
      offer_item.view.row_len  = offer_row_len;
      offer_item.view.num_rows = offer_num_rows;
    end else begin
      offer_item.view.row_len  = view_row_len;
      offer_item.view.num_rows = view_num_rows;
    end
    if (offer_kind == PCD_KIND_PIXEL) begin
      offer_item.view.row = next_row;
      offer_item.view.column = next_column;
      offer_item.view.index = next_index;
      offer_item.raw_count = PCD_COUNT_W'(next_tag);
    end
  end

  always_comb begin
    if (offer && !head_held) begin
      assume (out_of_reset);
      assume (offer_kind inside {PCD_KIND_HEADER, PCD_KIND_PIXEL, PCD_KIND_TRAILER});
      if (offer_kind == PCD_KIND_HEADER) begin
        assume (!view_open);
        assume (offer_row_len >= PCD_GEOM_W'(PCD_ROW_LEN_MIN));
        assume (offer_row_len <= PCD_GEOM_W'(MAX_ROW_LEN));
        assume (offer_num_rows >= PCD_GEOM_W'(PCD_NUM_ROWS_MIN));
      end else begin
        assume (view_open);
      end
      if (offer_kind == PCD_KIND_PIXEL) begin
        assume (next_row < view_num_rows);
      end
    end
  end

  // Hold the head until the stencil pops it, as the FIFO does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_held <= 1'b0;
    end else if (head_valid && !pop) begin
      head_held <= 1'b1;
    end else begin
      head_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!head_held) begin
      held_item <= offer_item;
    end
  end

  assign head_valid = head_held || offer;
  assign head_item  = head_held ? held_item : offer_item;

  // Present the head as the FIFO would, packed by the stencil's own push logic
  always_comb begin
    assume (u_stencil.head_valid == (rst_n && head_valid));
    assume (u_stencil.head_bits == u_stencil.push_entry);
  end

  assign pop = u_stencil.head_pop;
  assign pop_header = pop && (head_item.view.kind == PCD_KIND_HEADER);
  assign pop_pixel = pop && (head_item.view.kind == PCD_KIND_PIXEL);
  assign pop_trailer = pop && (head_item.view.kind == PCD_KIND_TRAILER);

  // Follow the framing of the popped items
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_open   <= 1'b0;
      next_row    <= '0;
      next_column <= '0;
      next_index  <= '0;
      row_tag     <= '0;
    end else if (pop_header) begin
      view_open     <= 1'b1;
      view_row_len  <= head_item.view.row_len;
      view_num_rows <= head_item.view.num_rows;
      next_row      <= '0;
      next_column   <= '0;
      next_index    <= '0;
    end else if (pop_trailer) begin
      view_open <= 1'b0;
    end else if (pop_pixel) begin
      row_tag    <= next_tag.row;
      next_index <= next_index + 1'b1;
      if (next_column == view_row_len - 1'b1) begin
        next_row    <= next_row + 1'b1;
        next_column <= '0;
      end else begin
        next_column <= next_column + 1'b1;
      end
    end
  end

  // Tag the popped pixels, with rows numbered across views
  tag_t pop_tag;

  assign pop_tag = next_tag;

  // Follow the rows of the issued pixels
  logic                               pixel_s1;
  logic               [TAG_ROW_W-1:0] issue_row_tag;
  tag_t                               issue_tag_s1;
  tag_t                               issue_tag_s2;
  tag_t                               issue_tag_s3;
  pcd_stencil_issue_t                 issue_s1;
  pcd_stencil_issue_t                 issue_s3;
  logic                               pixel_s3;
  logic                               first_s3;
  logic                               centre_s1;

  assign issue_s1 = u_stencil.issue_item_s1;
  assign pixel_s1 = u_stencil.issue_valid_s1 && (issue_s1.kind == PCD_KIND_PIXEL);
  assign issue_tag_s1 = '{
          row: (issue_s1.column == '0) ? issue_row_tag + 1'b1 : issue_row_tag,
          column: COLUMN_W'(issue_s1.column)
      };

  always_ff @(posedge clk) begin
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

  assign issue_s3  = u_stencil.issue_item_s3;
  assign pixel_s3  = u_stencil.issue_valid_s3 && (issue_s3.kind == PCD_KIND_PIXEL);
  assign first_s3  = pixel_s3 && issue_s3.left_missing && !issue_s3.above_missing;
  assign centre_s1 = pixel_s1 && issue_s1.left_missing && issue_s1.above_missing;

`ifdef STENCIL_ORDER

  // Count the items popped and not yet issued
  logic [HELD_W-1:0] held;
  logic              valid_s1;

  assign valid_s1 = u_stencil.issue_valid_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(pop) - HELD_W'(valid_s1);
    end
  end

  // Watch one item from its pop to its issue
  logic                      watching;
  logic                      watched_left;
  pcd_cp_item_t              watched;
  logic         [HELD_W-1:0] watched_ahead;
  logic                      watch_start;
  logic                      watched_out;
  pcd_frame_t                frame_s1;

  assign watch_start = !watching && !watched_left && watch_pick && pop;
  assign watched_out = watching && valid_s1 && (watched_ahead == '0);
  assign frame_s1 = pcd_frame_t'(issue_s1.body[PCD_FRAME_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching      <= 1'b0;
      watched_left  <= 1'b0;
      watched_ahead <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched       <= head_item;
      watched_ahead <= held - HELD_W'(valid_s1);
    end else if (watching && valid_s1) begin
      if (watched_ahead == '0) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_ahead <= watched_ahead - 1'b1;
      end
    end
  end

  // Items issue once each, in input order, at their own place
  // From the issue the window and the sums are a fixed pipeline of five stages.
  always_comb begin
    if (rst_n) begin
      assert (!valid_s1 || (held != '0));
      assert (!watching || (watched_ahead < held));
    end
    if (rst_n && watched_out) begin
      assert (issue_s1.kind == watched.view.kind);
      if (watched.view.kind == PCD_KIND_PIXEL) begin
        assert (issue_s1.row == watched.view.row);
        assert (issue_s1.column == watched.view.column);
        assert (issue_s1.index == watched.view.index);
        assert (issue_tag_s1 == tag_t'(watched.raw_count[$bits(tag_t)-1:0]));
      end else begin
        assert (frame_s1.kind == watched.view.kind);
        assert (frame_s1.row_len == watched.view.row_len);
        assert (frame_s1.num_rows == watched.view.num_rows);
      end
    end
  end

`else

  // Tag every ring entry and first pixel register with the pixel written into it
  // The writes come one cycle after the pop. The entry is the one the stencil writes, so the
  // reads below show that each finds its own neighbour wherever the stencil places pixels.
  logic written;
  tag_t written_tag;
  logic written_kept;
  logic write_bank;
  tag_t entry_tag[PCD_RING_BANKS][BANK_DEPTH];
  tag_t first_tag[PCD_FIRST_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else begin
      written <= pop_pixel;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_pixel) begin
      written_tag  <= pop_tag;
      written_kept <= (next_column == '0) && (next_row != '0);
    end
  end

  // Two banks, so the bank written is the upper write enable
  assign write_bank = u_stencil.bank_write_s1[1];

  always_ff @(posedge clk) begin
    if (rst_n && written) begin
      entry_tag[write_bank][u_stencil.write_address_s1] <= written_tag;
    end
    if (rst_n && u_stencil.first_write_s1) begin
      first_tag[u_stencil.first_slot_s1] <= written_tag;
    end
  end

  // Every popped pixel is written once, and to a first pixel register at the start of a row below
  // a view's first row
  always_comb begin
    if (rst_n) begin
      assert (!(&u_stencil.bank_write_s1));
      assert ((|u_stencil.bank_write_s1) == written);
      assert (u_stencil.first_write_s1 == (written && written_kept));
    end
  end

  // Ring ownership: every read finds the neighbour that the issued pixel needs
  // The above neighbour, or a view's first centre, is read from one bank and the right neighbour
  // from the other. An entry overwritten before its last read would hold another pixel's tag.
  logic              right_bank_s1;
  logic              above_bank_s1;
  logic [BANK_W-1:0] above_address_s1;
  logic [BANK_W-1:0] right_address_s1;

  assign right_bank_s1 = issue_s1.right_bank;
  assign above_bank_s1 = !issue_s1.right_bank;
  assign above_address_s1 = u_stencil.bank_read_address_s1[above_bank_s1];
  assign right_address_s1 = u_stencil.bank_read_address_s1[right_bank_s1];

  always_comb begin
    if (rst_n && pixel_s1) begin
      assert (issue_s1.above_missing == (issue_s1.row == '0));
      assert (issue_s1.left_missing == (issue_s1.column == '0));
      if (!issue_s1.above_missing) begin
        assert (u_stencil.bank_read_s1[above_bank_s1]);
        assert (entry_tag[above_bank_s1][above_address_s1] == tag_t
'{row: issue_tag_s1.row - 1'b1, column: issue_tag_s1.column}
        );
      end
      if (!issue_s1.right_missing) begin
        assert (u_stencil.bank_read_s1[right_bank_s1]);
        assert (entry_tag[right_bank_s1][right_address_s1] == tag_t
'{row: issue_tag_s1.row, column: issue_tag_s1.column + 1'b1}
        );
      end
    end
    if (rst_n && centre_s1) begin
      assert (u_stencil.bank_read_s1[above_bank_s1]);
      assert (entry_tag[above_bank_s1][above_address_s1] == issue_tag_s1);
    end
    if (rst_n && first_s3) begin
      assert (first_tag[issue_s3.first_slot] == issue_tag_s3);
    end
  end

  // No bank is read and written at one entry in a cycle
  always_comb begin
    if (rst_n) begin
      for (int bank = 0; bank < PCD_RING_BANKS; bank++) begin
        assert (!(u_stencil.bank_read_s1[bank] && u_stencil.bank_write_s1[bank]
            && (u_stencil.bank_read_address_s1[bank] == u_stencil.write_address_s1)));
      end
    end
  end

`endif

endmodule
