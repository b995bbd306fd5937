// Projection compressor shared definitions

package vhc_pc_pkg;

  // Stream widths
  localparam int unsigned PC_IN_W = 32;
  localparam int unsigned PC_OUT_W = 64;
  localparam int unsigned PC_VALUE_W = 24;
  localparam int unsigned PC_SIDE_W = 8;

  // Geometry and view limits
  localparam int unsigned PC_ROW_LEN_W = 12;
  localparam int unsigned PC_ROW_LEN_MIN = 2;
  localparam int unsigned PC_ROW_LEN_RESET = 128;
  localparam int unsigned PC_COUNT_FIELD_W = 16;
  localparam int unsigned PC_VIEW_SAMPLES_MAX = 2 ** PC_COUNT_FIELD_W - 1;

  // Blocks and options
  localparam int unsigned PC_BLOCK_LEN = 16;
  localparam int unsigned PC_BLOCK_POS_W = 4;
  localparam int unsigned PC_BLOCK_LEN_W = 5;
  localparam int unsigned PC_SHORT_LEN_W = 4;
  localparam int unsigned PC_OPTION_W = 5;
  localparam int unsigned PC_NUM_K = 24;
  localparam int unsigned PC_K_W = 5;
  localparam int unsigned PC_ESCAPE_Q = 16;
  localparam int unsigned PC_ESCAPE_LEN = PC_ESCAPE_Q + PC_VALUE_W;
  localparam int unsigned PC_RAW_LEN = PC_VALUE_W;
  localparam int unsigned PC_COST_W = 10;
  localparam int unsigned PC_CODE_LEN_W = 6;

  localparam logic [PC_OPTION_W-1:0] PC_OPT_RAW = 5'd24;
  localparam logic [PC_OPTION_W-1:0] PC_OPT_ZERO = 5'd25;
  localparam logic [PC_OPTION_W-1:0] PC_OPT_SHORT = 5'd26;
  localparam logic [PC_OPTION_W-1:0] PC_OPT_END = 5'd27;

  // Items between the coder and the packer
  localparam int unsigned PC_ITEM_BITS = 64;
  localparam int unsigned PC_ITEM_LEN_W = 7;
  localparam int unsigned PC_END_LEN = PC_OPTION_W + 2 + PC_COUNT_FIELD_W;

  // Packet header word
  localparam logic [15:0] PC_SYNC = 16'h5CA7;
  localparam logic [3:0] PC_VERSION = 4'h1;

  // Output buffering and reservations
  localparam int unsigned PC_OUT_DEPTH = 128;
  localparam int unsigned PC_OUT_SKID = 1;
  // Hold at most 88 words for output, fewer than the banks take. Every word ahead of a
  // trailer's final word holds a credit, so after a long stall they drain within the
  // latency bound. The banks stay at two macros of 64 words, the smallest that fit.
  localparam int unsigned PC_CREDITS = 88;
  localparam int unsigned PC_CREDIT_W = $clog2(PC_CREDITS + 1);
  localparam int unsigned PC_CREDIT_RETURN_W = 3;
  localparam int unsigned PC_RESERVE_BEAT = 1;
  localparam int unsigned PC_RESERVE_TRAILER = 3;
  localparam int unsigned PC_RESERVE_MAX = PC_RESERVE_TRAILER;
  localparam int unsigned PC_WORDS_PER_CYCLE = 3;
  localparam int unsigned PC_WORD_COUNT_W = 2;

  // Sample ring and option queue
  // The ring proof bounds the ring at 20 entries, so the ring takes the next power of two.
  localparam int unsigned PC_RING_DEPTH = 32;
  localparam int unsigned PC_OPTION_QUEUE_DEPTH = 8;
  localparam int unsigned PC_SELECT_LATENCY_MAX = 16;

  // Bus widths
  localparam int unsigned PC_APB_ADDR_W = 12;
  localparam int unsigned PC_APB_DATA_W = 32;

  // Register map
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_ID = 12'h000;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_BUILD = 12'h004;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_CTRL = 12'h008;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_ROW_LEN = 12'h00C;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_STATUS = 12'h010;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_IRQ_STATUS = 12'h100;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_IRQ_ENABLE = 12'h104;
  localparam logic [PC_APB_ADDR_W-1:0] PC_REG_COUNT_BASE = 12'h200;
  localparam logic [PC_APB_DATA_W-1:0] PC_ID_VALUE = 32'h5648_5001;

  localparam int unsigned PC_CTRL_ENABLE = 0;
  localparam int unsigned PC_CTRL_FORCE_RAW = 1;

  localparam int unsigned PC_STATUS_VIEW_OPEN = 0;
  localparam int unsigned PC_STATUS_DROPPING = 1;
  localparam int unsigned PC_STATUS_OUTPUT_EMPTY = 2;
  localparam int unsigned PC_STATUS_IDLE = 3;

  // Events, one counter and one interrupt status bit each
  localparam int unsigned PC_EV_VIEW_IN = 0;
  localparam int unsigned PC_EV_PACKET_OUT = 1;
  localparam int unsigned PC_EV_VIEW_DROPPED = 2;
  localparam int unsigned PC_EV_NO_TRAILER = 3;
  localparam int unsigned PC_EV_LONG = 4;
  localparam int unsigned PC_EV_ORPHAN = 5;
  localparam int unsigned PC_EV_SAMPLE_IN = 6;
  localparam int unsigned PC_EV_WORD_OUT = 7;
  localparam int unsigned PC_EV_ESCAPE = 8;
  localparam int unsigned PC_EV_BLOCK_ZERO = 9;
  localparam int unsigned PC_EV_BLOCK_RAW = 10;
  localparam int unsigned PC_EV_BLOCK_RICE = 11;
  localparam int unsigned PC_NUM_EVENTS = 12;

  typedef enum logic [1:0] {
    PC_KIND_HEADER  = 2'd0,
    PC_KIND_SAMPLE  = 2'd1,
    PC_KIND_TRAILER = 2'd2
  } pc_kind_e;

  // Input sample word
  typedef struct packed {
    logic [PC_SIDE_W-1:0]  side;
    logic [PC_VALUE_W-1:0] value;
  } pc_sample_t;

  // Mapped residual with its side field
  typedef struct packed {
    logic [PC_SIDE_W-1:0]  side;
    logic [PC_VALUE_W-1:0] mapped;
  } pc_resid_t;

  // Packet header word
  typedef struct packed {
    logic [15:0]             sync;
    logic [3:0]              version;
    logic [PC_ROW_LEN_W-1:0] row_len;
    logic [PC_IN_W-1:0]      header;
  } pc_packet_header_t;

  // Packet final word
  typedef struct packed {
    logic [PC_IN_W-1:0] trailer;
    logic [31:0]        crc;
  } pc_packet_final_t;

  // View close status, carried by a trailer item
  typedef struct packed {
    logic                        unterminated;
    logic                        overlong;
    logic [PC_COUNT_FIELD_W-1:0] count;
  } pc_close_t;

  // Frame unit to predictor, one item per cycle at most
  typedef struct packed {
    pc_kind_e                  kind;
    logic [PC_IN_W-1:0]        word;
    logic [PC_ROW_LEN_W-1:0]   row_len;
    logic                      force_raw;
    logic [PC_ROW_LEN_W-1:0]   column;
    logic                      first_row;
    logic [PC_BLOCK_POS_W-1:0] block_pos;
    pc_close_t                 close;
  } pc_frame_item_t;

  // Predictor to selector
  typedef struct packed {
    pc_kind_e                  kind;
    logic [PC_IN_W-1:0]        word;
    logic                      side_same;
    logic [PC_ROW_LEN_W-1:0]   row_len;
    logic                      force_raw;
    logic [PC_BLOCK_POS_W-1:0] block_pos;
    pc_close_t                 close;
  } pc_resid_item_t;

  // Selector to coder, in input order, once the block's option is known
  typedef struct packed {
    pc_kind_e                  kind;
    logic [PC_IN_W-1:0]        word;
    logic                      side_same;
    logic                      block_first;
    logic [PC_OPTION_W-1:0]    option;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      block_side_same;
    logic [PC_ROW_LEN_W-1:0]   row_len;
    pc_close_t                 close;
  } pc_sel_item_t;

  // Coder to packer: up to 64 bits, first bit in bit 63
  typedef struct packed {
    pc_kind_e                 kind;
    logic [PC_ITEM_BITS-1:0]  bits;
    logic [PC_ITEM_LEN_W-1:0] length;
    logic [PC_IN_W-1:0]       word;
    logic [PC_ROW_LEN_W-1:0]  row_len;
  } pc_code_item_t;

  // Packer to output FIFO
  typedef struct packed {
    logic                first;
    logic                last;
    logic [PC_OUT_W-1:0] data;
  } pc_out_word_t;

endpackage
