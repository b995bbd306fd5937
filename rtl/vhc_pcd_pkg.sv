// Photon-counting correction engine shared definitions

package vhc_pcd_pkg;

  // Stream widths
  localparam int unsigned PCD_IN_W = 64;
  localparam int unsigned PCD_OUT_W = 128;
  localparam int unsigned PCD_WORD_W = 32;

  // Threshold counts
  localparam int unsigned PCD_THRESHOLDS = 4;
  localparam int unsigned PCD_THRESHOLD_W = 2;
  localparam int unsigned PCD_COUNT_W = 16;
  localparam logic [PCD_COUNT_W-1:0] PCD_COUNT_MAX = 16'hFFFF;

  // Geometry fields, wide enough for every parameter value
  localparam int unsigned PCD_GEOM_W = 16;
  localparam int unsigned PCD_ROW_LEN_MIN = 2;
  localparam int unsigned PCD_NUM_ROWS_MIN = 1;

  // Rate index u = (C0 * DEAD_TIME * RATE_SCALE) >> 24
  localparam int unsigned PCD_DEAD_TIME_W = 12;
  localparam int unsigned PCD_RATE_SCALE_W = 16;
  localparam int unsigned PCD_RATE_PRODUCT_W = PCD_COUNT_W + PCD_DEAD_TIME_W;
  localparam int unsigned PCD_RATE_FULL_W = PCD_RATE_PRODUCT_W + PCD_RATE_SCALE_W;
  localparam int unsigned PCD_RATE_SHIFT = 24;
  localparam int unsigned PCD_RATE_W = 16;
  localparam int unsigned PCD_SEGMENTS = 256;
  localparam int unsigned PCD_SEGMENT_W = 8;
  localparam int unsigned PCD_FRACTION_W = 8;

  // Rate curves: base K and step D, 16 fraction bits each
  localparam int unsigned PCD_CURVE_W = 18;
  localparam int unsigned PCD_CURVE_FRAC = 16;
  localparam int unsigned PCD_CURVE_WORD_W = 2 * PCD_CURVE_W * PCD_THRESHOLDS;

  // Interpolated factor k = K * 2^8 + D * f, 24 fraction bits, clamped to 0 .. 2^26 - 1
  localparam int unsigned PCD_GAIN_W = 26;
  localparam int unsigned PCD_GAIN_FRAC = 24;
  localparam logic [PCD_GAIN_W-1:0] PCD_GAIN_ONE = 26'(1) << PCD_GAIN_FRAC;

  // Corrected count C' = (C * k + 2^12) >> 13, 11 fraction bits
  localparam int unsigned PCD_CP_W = 29;
  localparam int unsigned PCD_CP_FRAC = 11;
  localparam int unsigned PCD_CP_SHIFT = PCD_GAIN_FRAC - PCD_CP_FRAC;

  // Neighbour sum S of four C' values
  localparam int unsigned PCD_SUM_W = PCD_CP_W + 2;

  // Matrix coefficients, signed with 14 fraction bits
  localparam int unsigned PCD_COEF_W = 16;
  localparam int unsigned PCD_COEF_FRAC = 14;
  localparam logic signed [PCD_COEF_W-1:0] PCD_COEF_ONE = 16'sh4000;
  localparam int unsigned PCD_COEFS = 2 * PCD_THRESHOLDS * PCD_THRESHOLDS;

  // Output value y = sat24((sum + 2^20) >> 21), 4 fraction bits
  localparam int unsigned PCD_Y_W = 24;
  localparam int unsigned PCD_Y_FRAC = 4;
  localparam int unsigned PCD_Y_SHIFT = PCD_COEF_FRAC + PCD_CP_FRAC - PCD_Y_FRAC;
  localparam int unsigned PCD_ACC_W = PCD_COEF_W + PCD_SUM_W + 1 + 3;

  // Pixel table entry
  localparam int unsigned PCD_PIXEL_ENTRY_W = PCD_DEAD_TIME_W + 1;

  typedef struct packed {
    logic                       bad;
    logic [PCD_DEAD_TIME_W-1:0] dead_time;
  } pcd_pixel_entry_t;

  // Curve segment word, threshold 0 in the low bits, K below D
  typedef struct packed {
    logic signed [PCD_CURVE_W-1:0] step;
    logic [PCD_CURVE_W-1:0]        base;
  } pcd_curve_point_t;

  typedef pcd_curve_point_t [PCD_THRESHOLDS-1:0] pcd_curve_word_t;

  // Coefficient set, M then K, row b column i at index 4 b + i
  typedef logic signed [PCD_COEF_W-1:0] pcd_coef_t;

  typedef struct packed {
    pcd_coef_t [PCD_THRESHOLDS-1:0][PCD_THRESHOLDS-1:0] k;
    pcd_coef_t [PCD_THRESHOLDS-1:0][PCD_THRESHOLDS-1:0] m;
  } pcd_coef_set_t;

  // Table sets
  localparam int unsigned PCD_SETS = 2;
  localparam int unsigned PCD_PIXEL_READ_LATENCY = 3;
  localparam int unsigned PCD_CURVE_READ_LATENCY = 3;

  // Every item leaves ingest within three cycles of the handshake that made it, so a set
  // stays busy for four cycles after a swap even with nothing in flight
  localparam int unsigned PCD_INGEST_LATENCY_MAX = 3;
  localparam int unsigned PCD_SWAP_HOLD = PCD_INGEST_LATENCY_MAX + 1;
  localparam int unsigned PCD_TABLE_RESPONSE_MAX = 6;

  // Table port selections and sizes in 32-bit words
  localparam logic [1:0] PCD_TABLE_PIXEL = 2'd0;
  localparam logic [1:0] PCD_TABLE_CURVE = 2'd1;
  localparam logic [1:0] PCD_TABLE_COEF = 2'd2;
  localparam int unsigned PCD_CURVE_WORDS = PCD_SEGMENTS * PCD_THRESHOLDS * 2;
  localparam int unsigned PCD_TABLE_ADDR_W = 16;

  // Buffers and credits
  localparam int unsigned PCD_STENCIL_FIFO_DEPTH = 64;
  localparam int unsigned PCD_OUT_FIFO_DEPTH = 512;

  // Pixel flags, bits 127:112 of an output pixel beat
  localparam int unsigned PCD_FLAGS_W = 16;
  localparam int unsigned PCD_FLAG_BAD = 0;
  localparam int unsigned PCD_FLAG_SATURATED = 1;
  localparam int unsigned PCD_FLAG_ORDER = 2;
  localparam int unsigned PCD_FLAG_RANGE = 3;
  localparam int unsigned PCD_FLAG_INTERPOLATED = 4;
  localparam int unsigned PCD_FLAG_UNRECOVERED = 5;
  localparam int unsigned PCD_FLAG_SUBSTITUTED = 6;
  localparam int unsigned PCD_FLAG_CLIPPED = 7;
  localparam int unsigned PCD_FLAG_NO_CAL = 8;

  // View status, bits 7:0 of an output trailer beat
  localparam int unsigned PCD_STATUS_W = 8;
  localparam int unsigned PCD_VIEW_CRC_ERROR = 0;
  localparam int unsigned PCD_VIEW_GAP = 1;
  localparam int unsigned PCD_VIEW_SHORT = 2;
  localparam int unsigned PCD_VIEW_LONG = 3;
  localparam int unsigned PCD_VIEW_UNTERMINATED = 4;
  localparam int unsigned PCD_VIEW_NO_CAL = 5;

  // Bus widths
  localparam int unsigned PCD_APB_ADDR_W = 12;
  localparam int unsigned PCD_APB_DATA_W = 32;

  // Register map
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_ID = 12'h000;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_MAX_ROW_LEN = 12'h004;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_MAX_PIXELS = 12'h008;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_CTRL = 12'h010;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_STATUS = 12'h014;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_ROW_LEN = 12'h018;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_NUM_ROWS = 12'h01C;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_RATE_SCALE = 12'h020;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_TABLE_ID = 12'h024;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_ACTIVE_TABLE_ID = 12'h028;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_SWAP = 12'h02C;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_TABLE_SEL = 12'h030;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_TABLE_ADDR = 12'h034;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_TABLE_DATA = 12'h038;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_TABLE_VALID = 12'h03C;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_IRQ_STATUS = 12'h100;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_IRQ_ENABLE = 12'h104;
  localparam logic [PCD_APB_ADDR_W-1:0] PCD_REG_COUNT_BASE = 12'h200;
  localparam logic [PCD_APB_DATA_W-1:0] PCD_ID_VALUE = 32'h5648_4401;

  localparam int unsigned PCD_CTRL_ENABLE = 0;

  localparam int unsigned PCD_STATUS_IDLE = 0;
  localparam int unsigned PCD_STATUS_SWAP_PENDING = 1;
  localparam int unsigned PCD_STATUS_SHADOW_BUSY = 2;
  localparam int unsigned PCD_STATUS_ACTIVE_VALID = 3;
  localparam int unsigned PCD_STATUS_SHADOW_VALID = 4;
  localparam int unsigned PCD_STATUS_VIEW_OPEN = 5;
  localparam int unsigned PCD_STATUS_ACTIVE_SET = 6;

  // Events, one counter and one interrupt status bit each
  localparam int unsigned PCD_EV_VIEW_IN = 0;
  localparam int unsigned PCD_EV_VIEW_OUT = 1;
  localparam int unsigned PCD_EV_VIEW_DROPPED = 2;
  localparam int unsigned PCD_EV_CRC_ERROR = 3;
  localparam int unsigned PCD_EV_GAP = 4;
  localparam int unsigned PCD_EV_SHORT = 5;
  localparam int unsigned PCD_EV_LONG = 6;
  localparam int unsigned PCD_EV_UNTERMINATED = 7;
  localparam int unsigned PCD_EV_ORPHAN = 8;
  localparam int unsigned PCD_EV_PIXEL_IN = 9;
  localparam int unsigned PCD_EV_BAD = 10;
  localparam int unsigned PCD_EV_SATURATED = 11;
  localparam int unsigned PCD_EV_ORDER = 12;
  localparam int unsigned PCD_EV_RANGE = 13;
  localparam int unsigned PCD_EV_UNRECOVERED = 14;
  localparam int unsigned PCD_EV_CLIPPED = 15;
  localparam int unsigned PCD_EV_SWAP = 16;
  localparam int unsigned PCD_EV_REFUSED = 17;
  localparam int unsigned PCD_NUM_EVENTS = 18;

  typedef enum logic [1:0] {
    PCD_KIND_HEADER  = 2'd0,
    PCD_KIND_PIXEL   = 2'd1,
    PCD_KIND_TRAILER = 2'd2
  } pcd_kind_e;

  // Input pixel beat
  typedef logic [PCD_THRESHOLDS-1:0][PCD_COUNT_W-1:0] pcd_counts_t;

  // Trailer item data
  typedef struct packed {
    logic [PCD_WORD_W-1:0] dropped;
    logic [PCD_WORD_W-1:0] pixels;
  } pcd_trailer_data_t;

  // View context carried by every item
  typedef struct packed {
    pcd_kind_e               kind;
    logic                    set;
    logic                    no_cal;
    logic [PCD_GEOM_W-1:0]   row_len;
    logic [PCD_GEOM_W-1:0]   num_rows;
    logic [PCD_GEOM_W-1:0]   row;
    logic [PCD_GEOM_W-1:0]   column;
    logic [PCD_GEOM_W-1:0]   index;
    logic [PCD_STATUS_W-1:0] status;
  } pcd_context_t;

  // Ingest to pile-up: counts of a pixel, the header word, or the trailer data. The rate
  // scale is taken at the header and carried on every item of the view.
  typedef struct packed {
    pcd_context_t                view;
    logic [PCD_RATE_SCALE_W-1:0] rate_scale;
    logic                        saturated;
    logic                        order;
    logic [PCD_IN_W-1:0]         data;
  } pcd_in_item_t;

  typedef logic [PCD_THRESHOLDS-1:0][PCD_CP_W-1:0] pcd_cp_t;
  typedef logic [PCD_THRESHOLDS-1:0][PCD_SUM_W-1:0] pcd_sum_t;
  typedef logic signed [PCD_THRESHOLDS-1:0][PCD_Y_W-1:0] pcd_y_t;

  // Pile-up to repair, and repair to stencil
  typedef struct packed {
    pcd_context_t           view;
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_cp_t                cp;
    logic [PCD_IN_W-1:0]    data;
  } pcd_cp_item_t;

  // Stencil to matrix
  typedef struct packed {
    pcd_context_t           view;
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_cp_t                cp;
    pcd_sum_t               sum;
    logic [PCD_IN_W-1:0]    data;
  } pcd_stencil_item_t;

  // Matrix to egress
  typedef struct packed {
    pcd_context_t           view;
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_y_t                 y;
    logic [PCD_IN_W-1:0]    data;
  } pcd_out_item_t;

  // Register block to table unit
  typedef struct packed {
    logic                      write;
    logic [PCD_APB_ADDR_W-1:0] addr;
    logic [PCD_APB_DATA_W-1:0] wdata;
  } pcd_table_request_t;

endpackage
