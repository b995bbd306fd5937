// Photon-counting stencil definitions

package vhc_pcd_stencil_pkg;

  import vhc_pcd_pkg::*;

  // Row slots in rotation
  localparam int unsigned PCD_SLOT_W = 2;

  // Pixel word kept in a row slot
  typedef struct packed {
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_cp_t                cp;
  } pcd_slot_word_t;

  // Header or trailer as it passes the stencil
  typedef struct packed {
    pcd_context_t        view;
    logic [PCD_IN_W-1:0] data;
  } pcd_frame_t;

  // A body holds a frame, or a pixel word in its low bits
  localparam int unsigned PCD_BODY_W = $bits(pcd_frame_t);

  // Input FIFO entry, with the view's drain worked out for the case that the view ends here
  typedef struct packed {
    pcd_kind_e             kind;
    logic [PCD_GEOM_W-1:0] column;
    logic                  row_zero;
    logic [PCD_GEOM_W-1:0] drain_count;
    logic [PCD_BODY_W-1:0] body;
  } pcd_stencil_entry_t;

  // Header or trailer waiting for its issue, with the drain that a trailer starts
  typedef struct packed {
    logic                  trailer;
    logic [PCD_GEOM_W-1:0] drain_count;
    logic [PCD_BODY_W-1:0] body;
  } pcd_queued_frame_t;

  // Issued item on its way to the window, with the neighbours known to be missing
  typedef struct packed {
    pcd_kind_e             kind;
    logic [PCD_GEOM_W-1:0] row;
    logic [PCD_GEOM_W-1:0] column;
    logic [PCD_GEOM_W-1:0] index;
    logic [PCD_SLOT_W-1:0] centre_slot;
    logic [PCD_SLOT_W-1:0] above_slot;
    logic                  left_missing;
    logic                  right_missing;
    logic                  above_missing;
    logic                  below_missing;
    logic [PCD_BODY_W-1:0] body;
  } pcd_stencil_issue_t;

  // Next slot in rotation
  function automatic logic [PCD_SLOT_W-1:0] pcd_slot_next(input logic [PCD_SLOT_W-1:0] slot);
    return (slot == PCD_SLOT_W'(PCD_ROW_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Previous slot in rotation
  function automatic logic [PCD_SLOT_W-1:0] pcd_slot_previous(input logic [PCD_SLOT_W-1:0] slot);
    return (slot == '0) ? PCD_SLOT_W'(PCD_ROW_SLOTS - 1) : slot - 1'b1;
  endfunction

  // Rows from the earlier slot's row to the later one's, when they are at most three apart
  function automatic logic [PCD_SLOT_W-1:0] pcd_slot_distance(input logic [PCD_SLOT_W-1:0] later,
                                                              input logic [PCD_SLOT_W-1:0] earlier);
    return (later >= earlier) ? later - earlier : later + PCD_SLOT_W'(PCD_ROW_SLOTS) - earlier;
  endfunction

endpackage
