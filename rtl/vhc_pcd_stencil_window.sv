// Photon-counting stencil window and neighbour sums

module vhc_pcd_stencil_window
  import vhc_pcd_pkg::*;
  import vhc_pcd_stencil_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             first_write_s1,
    input logic           [PCD_FIRST_W-1:0] first_slot_s1,
    input pcd_slot_word_t                   first_word_s1,

    input logic                                    issue_valid_s3,
    input pcd_stencil_issue_t                      issue_item_s3,
    input pcd_slot_word_t     [PCD_RING_BANKS-1:0] bank_word_s3,

    output logic              stencil_matrix_valid,
    output pcd_stencil_item_t stencil_matrix_item
);

  localparam int unsigned WORD_W = $bits(pcd_slot_word_t);
  localparam int unsigned NEIGHBOURS = 4;
  localparam int unsigned LEFT = 0;
  localparam int unsigned RIGHT = 1;
  localparam int unsigned ABOVE = 2;
  localparam int unsigned BELOW = 3;
  localparam int unsigned PAIR_W = PCD_CP_W + 1;

  typedef pcd_cp_t [NEIGHBOURS-1:0] terms_t;
  typedef logic [PCD_THRESHOLDS-1:0][PAIR_W-1:0] pair_sum_t;

  typedef struct packed {
    logic                  set;
    logic                  no_cal;
    logic [PCD_GEOM_W-1:0] row_len;
    logic [PCD_GEOM_W-1:0] num_rows;
  } view_fields_t;

  // Window state
  pcd_slot_word_t                  first_words    [PCD_FIRST_SLOTS];
  pcd_slot_word_t                  window_left;
  pcd_slot_word_t                  window_centre;
  view_fields_t                    view_s3;

  // Stage s3: the window of the issued pixel
  logic                            pixel_s3;
  logic                            header_s3;
  pcd_frame_t                      frame_s3;
  pcd_slot_word_t                  centre_s3;
  pcd_slot_word_t [NEIGHBOURS-1:0] neighbour_s3;
  logic           [NEIGHBOURS-1:0] missing_s3;
  terms_t                          terms_s3;
  pcd_cp_item_t                    item_s3;

  // Stages s4 and s5: the sums
  logic                            valid_s4;
  pcd_cp_item_t                    item_s4;
  terms_t                          terms_s4;
  pair_sum_t                       left_right_s4;
  pair_sum_t                       above_below_s4;
  logic                            valid_s5;
  pcd_cp_item_t                    item_s5;
  pair_sum_t                       left_right_s5;
  pair_sum_t                       above_below_s5;
  pcd_sum_t                        sum_s5;

  // Keep the first pixel of the last rows below a view's first row
  // A row's first pixel is the centre of its first output, whose above neighbour comes from
  // the same bank in the same cycle, so it is kept here rather than read.
  always_ff @(posedge clk) begin
    if (first_write_s1) begin
      first_words[first_slot_s1] <= first_word_s1;
    end
  end

  // Classify the issued item
  assign pixel_s3  = issue_valid_s3 && (issue_item_s3.kind == PCD_KIND_PIXEL);
  assign header_s3 = issue_valid_s3 && (issue_item_s3.kind == PCD_KIND_HEADER);
  assign frame_s3  = pcd_frame_t'(issue_item_s3.body[PCD_FRAME_W-1:0]);

  // Latch the view of the pixels that follow a header
  always_ff @(posedge clk) begin
    if (header_s3) begin
      view_s3 <= '{
          set: frame_s3.set,
          no_cal: frame_s3.no_cal,
          row_len: frame_s3.row_len,
          num_rows: frame_s3.num_rows
      };
    end
  end

  // Gather the centre and its neighbours
  // The first output of a view reads its centre through the above neighbour's port.
  always_comb begin
    if (!issue_item_s3.left_missing) begin
      centre_s3 = window_centre;
    end else if (issue_item_s3.above_missing) begin
      centre_s3 = bank_word_s3[!issue_item_s3.right_bank];
    end else begin
      centre_s3 = first_words[issue_item_s3.first_slot];
    end
  end

  assign neighbour_s3[LEFT]  = window_left;
  assign neighbour_s3[RIGHT] = bank_word_s3[issue_item_s3.right_bank];
  assign neighbour_s3[ABOVE] = bank_word_s3[!issue_item_s3.right_bank];
  assign neighbour_s3[BELOW] = pcd_slot_word_t'(issue_item_s3.body[WORD_W-1:0]);

  // Shift the centre row
  always_ff @(posedge clk) begin
    if (pixel_s3) begin
      window_left   <= centre_s3;
      window_centre <= neighbour_s3[RIGHT];
    end
  end

  // Substitute missing neighbours by the centre
  assign missing_s3[LEFT] = issue_item_s3.left_missing
      || neighbour_s3[LEFT].flags[PCD_FLAG_UNRECOVERED];
  assign missing_s3[RIGHT] = issue_item_s3.right_missing
      || neighbour_s3[RIGHT].flags[PCD_FLAG_UNRECOVERED];
  assign missing_s3[ABOVE] = issue_item_s3.above_missing
      || neighbour_s3[ABOVE].flags[PCD_FLAG_UNRECOVERED];
  assign missing_s3[BELOW] = issue_item_s3.below_missing
      || neighbour_s3[BELOW].flags[PCD_FLAG_UNRECOVERED];

  for (genvar neighbour = 0; neighbour < NEIGHBOURS; neighbour++) begin : g_term
    assign terms_s3[neighbour] = missing_s3[neighbour] ? centre_s3.cp : neighbour_s3[neighbour].cp;
  end

  // Build the item that leaves with the sums
  always_comb begin
    item_s3 = '0;
    if (pixel_s3) begin
      item_s3.view.kind = PCD_KIND_PIXEL;
      item_s3.view.set = view_s3.set;
      item_s3.view.no_cal = view_s3.no_cal;
      item_s3.view.row_len = view_s3.row_len;
      item_s3.view.num_rows = view_s3.num_rows;
      item_s3.view.row = issue_item_s3.row;
      item_s3.view.column = issue_item_s3.column;
      item_s3.view.index = issue_item_s3.index;
      item_s3.flags = centre_s3.flags;
      item_s3.flags[PCD_FLAG_SUBSTITUTED] = centre_s3.flags[PCD_FLAG_SUBSTITUTED] || (|missing_s3);
      item_s3.raw_count = centre_s3.raw_count;
      item_s3.cp = centre_s3.cp;
    end else begin
      item_s3.view.kind = frame_s3.kind;
      item_s3.view.set = frame_s3.set;
      item_s3.view.no_cal = frame_s3.no_cal;
      item_s3.view.row_len = frame_s3.row_len;
      item_s3.view.num_rows = frame_s3.num_rows;
      item_s3.view.status = frame_s3.status;
      item_s3.data = frame_s3.data;
    end
  end

  // Register the terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= issue_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s3) begin
      item_s4  <= item_s3;
      terms_s4 <= terms_s3;
    end
  end

  // Add pairs
  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_pair
    assign left_right_s4[b]  = PAIR_W'(terms_s4[LEFT][b]) + PAIR_W'(terms_s4[RIGHT][b]);
    assign above_below_s4[b] = PAIR_W'(terms_s4[ABOVE][b]) + PAIR_W'(terms_s4[BELOW][b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      item_s5 <= item_s4;
      left_right_s5 <= left_right_s4;
      above_below_s5 <= above_below_s4;
    end
  end

  // Add the pair sums
  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_sum
    assign sum_s5[b] = PCD_SUM_W'(left_right_s5[b]) + PCD_SUM_W'(above_below_s5[b]);
  end

  // Register the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stencil_matrix_valid <= 1'b0;
    end else begin
      stencil_matrix_valid <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      stencil_matrix_item <= '{
          view: item_s5.view,
          flags: item_s5.flags,
          raw_count: item_s5.raw_count,
          cp: item_s5.cp,
          sum: sum_s5,
          data: item_s5.data
      };
    end
  end

endmodule
