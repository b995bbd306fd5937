// Photon-counting stencil definitions

package vhc_pcd_stencil_pkg;

  import vhc_pcd_pkg::*;

  // Pixel ring banks, by address parity
  localparam int unsigned PCD_RING_BANKS = 2;

  // Spare ring entries past two rows, for the items owed while first rows pop
  localparam int unsigned PCD_RING_SPARE = 128;

  // First pixel registers of rows below a view's first row, in rotation
  localparam int unsigned PCD_FIRST_SLOTS = 4;
  localparam int unsigned PCD_FIRST_W = $clog2(PCD_FIRST_SLOTS);

  // Pixel word kept in the ring
  typedef struct packed {
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_cp_t                cp;
  } pcd_slot_word_t;

  // Header or trailer as it passes the stencil
  // Row, column and index are dropped, because no later unit reads them from a frame.
  typedef struct packed {
    pcd_kind_e               kind;
    logic                    set;
    logic                    no_cal;
    logic [PCD_GEOM_W-1:0]   row_len;
    logic [PCD_GEOM_W-1:0]   num_rows;
    logic [PCD_STATUS_W-1:0] status;
    logic [PCD_IN_W-1:0]     data;
  } pcd_frame_t;

  // A body holds a pixel word or a frame, in its low bits
  localparam int unsigned PCD_SLOT_WORD_W = $bits(pcd_slot_word_t);
  localparam int unsigned PCD_FRAME_W = $bits(pcd_frame_t);
  localparam int unsigned PCD_BODY_W =
      (PCD_SLOT_WORD_W > PCD_FRAME_W) ? PCD_SLOT_WORD_W : PCD_FRAME_W;

  // Input FIFO entry, with the view's drain worked out for the case that the view ends here
  typedef struct packed {
    pcd_kind_e             kind;
    logic [PCD_GEOM_W-1:0] column;
    logic                  row_zero;
    logic                  pad;
    logic [PCD_GEOM_W-1:0] drain_count;
    logic [PCD_BODY_W-1:0] body;
  } pcd_stencil_entry_t;

  // Header or trailer waiting for its issue, with the drain that a trailer starts
  // The drain is also flagged empty or single at the push, to keep the compares off the issue.
  typedef struct packed {
    logic                  trailer;
    logic                  drain_empty;
    logic                  drain_single;
    logic [PCD_GEOM_W-1:0] drain_count;
    pcd_frame_t            frame;
  } pcd_queued_frame_t;

  // Issued item on its way to the window, with the neighbours known to be missing
  typedef struct packed {
    pcd_kind_e              kind;
    logic [PCD_GEOM_W-1:0]  row;
    logic [PCD_GEOM_W-1:0]  column;
    logic [PCD_GEOM_W-1:0]  index;
    logic                   right_bank;
    logic [PCD_FIRST_W-1:0] first_slot;
    logic                   left_missing;
    logic                   right_missing;
    logic                   above_missing;
    logic                   below_missing;
    logic [PCD_BODY_W-1:0]  body;
  } pcd_stencil_issue_t;

endpackage
