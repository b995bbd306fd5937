// Vihren-CAL shared definitions

package vhc_pkg;

  // Geometry
  localparam int unsigned MAX_CONV = 512;
  localparam int unsigned CHAN_PER_CONV = 64;
  localparam int unsigned SLICES = 8;
  localparam int unsigned ROW_LEN = 128;
  localparam int unsigned MAX_CHAN = MAX_CONV * CHAN_PER_CONV;
  localparam int unsigned MAX_SETS = 2;
  localparam int unsigned CHAN_W = 15;
  localparam int unsigned CONV_W = 9;
  localparam int unsigned LOCAL_W = 6;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned COLUMN_W = 7;

  // Reference channels, local index within a converter
  localparam int unsigned REF_SHIELD_A = 0;
  localparam int unsigned REF_SHIELD_B = 1;
  localparam int unsigned REF_INJECT = 63;

  // Sample and table formats
  localparam int unsigned CODE_W = 20;
  localparam int unsigned VIEW_W = 16;
  localparam int unsigned OFS_W = 24;
  localparam int unsigned OFS_FRAC = 4;
  localparam int unsigned GAIN_W = 24;
  localparam int unsigned GAIN_FRAC = 22;
  localparam int unsigned SOFS_W = 16;
  localparam int unsigned SGAIN_W = 24;
  localparam int unsigned SGAIN_FRAC = 23;
  localparam int unsigned DIFF_W = 26;
  localparam int unsigned SCALED_W = 30;
  localparam int unsigned SCALED_FRAC = 6;
  localparam int unsigned OUT_W = 24;
  localparam int unsigned FLAG_W = 8;

  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << GAIN_FRAC;
  localparam logic [SGAIN_W-1:0] SGAIN_ONE = SGAIN_W'(1) << SGAIN_FRAC;

  // Accumulator word
  localparam int unsigned ACC_SUM_W = 32;
  localparam int unsigned ACC_REJECT_W = 6;
  localparam int unsigned ACC_W = ACC_SUM_W + ACC_REJECT_W + 1;

  // Capture limits
  localparam int unsigned FRAMES_W = 11;
  localparam int unsigned DIST_W = 17;

  // Buffering
  localparam int unsigned INGEST_FIFO_DEPTH = 256;
  localparam int unsigned EGRESS_FIFO_DEPTH = 512;
  localparam int unsigned TBL_RD_LAT = 4;
  localparam int unsigned RAM_RD_LAT = 2;

  // Bus widths
  localparam int unsigned AXIS_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 24;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;

  // Input header word
  typedef struct packed {
    logic [14:0] reserved;
    logic kv;
    logic [VIEW_W-1:0] view;
  } hdr_word_t;

  // Input sample word
  typedef struct packed {
    logic [8:0] reserved;
    logic [SLICE_W-1:0] tag;
    logic [CODE_W-1:0] code;
  } smp_word_t;

  // Per-sample flags, output bits 31:24
  typedef struct packed {
    logic interp_fail;
    logic interp;
    logic sat_out;
    logic bad;
    logic uncal;
    logic tag_err;
    logic stuck;
    logic sat_in;
  } smp_flags_t;

  // Output sample word
  typedef struct packed {
    smp_flags_t flags;
    logic signed [OUT_W-1:0] value;
  } out_smp_t;

  // Trailer status word, output trailer beat
  typedef struct packed {
    logic [15:0] samples;
    logic [2:0] reserved;
    logic slice_valid;
    logic flat_valid;
    logic dark_valid;
    logic set;
    logic slice_bank;
    logic flat_bank;
    logic dark_bank;
    logic kv_seq;
    logic gap;
    logic no_trailer;
    logic long_view;
    logic short_view;
    logic crc_err;
  } trl_status_t;

  // Beat kinds inside the block
  typedef enum logic [1:0] {
    BEAT_SAMPLE  = 2'd0,
    BEAT_HEADER  = 2'd1,
    BEAT_TRAILER = 2'd2
  } beat_kind_e;

  // Ingest flags carried with a sample
  typedef struct packed {
    logic tag_err;
    logic stuck;
    logic sat_in;
  } in_flags_t;

  // Internal sample payload: code and the slice that converted it
  typedef struct packed {
    logic [8:0] reserved;
    logic [SLICE_W-1:0] slice;
    logic [CODE_W-1:0] code;
  } int_smp_t;

  // Beat from ingest to the datapath
  // data holds hdr_word_t (header), int_smp_t (sample) or trl_status_t (trailer)
  typedef struct packed {
    beat_kind_e kind;
    logic [CHAN_W-1:0] chan;
    in_flags_t flags;
    logic [31:0] data;
  } beat_t;

  // Beat from the datapath to the output
  typedef struct packed {
    beat_kind_e kind;
    logic [CHAN_W-1:0] chan;
    logic [31:0] data;
  } out_beat_t;

  // Channel table entries
  typedef struct packed {
    logic bad;
    logic [GAIN_W-1:0] gain;
  } flat_entry_t;

  typedef struct packed {
    logic signed [SOFS_W-1:0] offset;
    logic [SGAIN_W-1:0] gain;
  } slice_entry_t;

  typedef slice_entry_t [SLICES-1:0] slice_word_t;

  // Table selection
  typedef enum logic {
    TBL_DARK = 1'b0,
    TBL_FLAT = 1'b1
  } chan_table_e;

  // Table bit vector of SWAP, COMPLETE and TABLE_STATUS
  localparam int unsigned TBL_BITS = 5;
  localparam int unsigned TBL_BIT_SLICE = 4;
  typedef logic [TBL_BITS-1:0] tbl_vec_t;

  // Active tables of the view at the read stage
  typedef struct packed {
    logic set;
    logic dark_bank;
    logic flat_bank;
    logic slice_bank;
    logic dark_valid;
    logic flat_valid;
    logic slice_valid;
  } view_tables_t;

  // Datapath read request, stage s0 of the datapath
  typedef struct packed {
    logic sample;
    logic slice;
    logic header;
    logic trailer;
    logic set;
    logic [CHAN_W-1:0] chan;
  } tbl_rd_req_t;

  // Datapath read response, TBL_RD_LAT cycles after its request
  typedef struct packed {
    logic [OFS_W-1:0] offset;
    flat_entry_t flat;
    slice_word_t slice;
    view_tables_t tables;
  } tbl_rd_rsp_t;

  // Datapath tap for the capture engines and the tracker
  typedef struct packed {
    logic valid;
    beat_kind_e kind;
    logic [CHAN_W-1:0] chan;
    logic set;
    logic [VIEW_W-1:0] view;
    smp_flags_t flags;
    logic signed [DIFF_W-1:0] x_sofs;
    logic signed [SOFS_W-1:0] slice_offset;
    logic signed [DIFF_W-1:0] diff;
    logic signed [SCALED_W-1:0] scaled;
    logic signed [OUT_W-1:0] value;
    logic [31:0] status;
  } tap_t;

  // Capture modes
  typedef enum logic [1:0] {
    CAP_DARK_MEAN = 2'd0,
    CAP_DARK_MIN  = 2'd1,
    CAP_FLAT      = 2'd2
  } cap_mode_e;

  // Capture states, CAP_STATUS.STATE
  typedef enum logic [2:0] {
    CAP_IDLE   = 3'd0,
    CAP_ARMED  = 3'd1,
    CAP_PASS   = 3'd2,
    CAP_DONE   = 3'd3,
    CAP_FAILED = 3'd4
  } cap_state_e;

  // Capture results, CAP_STATUS.RESULT
  typedef enum logic [3:0] {
    CAP_RES_NONE          = 4'd0,
    CAP_RES_OK            = 4'd1,
    CAP_RES_NO_PRIOR      = 4'd2,
    CAP_RES_BUSY          = 4'd3,
    CAP_RES_BAD_CONFIG    = 4'd4,
    CAP_RES_DISCARD_LIMIT = 4'd5,
    CAP_RES_ABORTED       = 4'd6
  } cap_result_e;

  // Event vector: bit i is counter i and interrupt status bit i
  typedef struct packed {
    logic view_in;
    logic view_out;
    logic trk_swap;
    logic cap_done;
    logic interp_fail;
    logic trk_skip_conv;
    logic trk_frozen;
    logic arm_refused;
    logic cap_error;
    logic flat_sticky;
    logic flat_clamp;
    logic flat_low;
    logic reject_limit;
    logic frame_discard;
    logic leak_frame;
    logic dark_outlier;
    logic cmd_refused;
    logic axi_gain_bad;
    logic axi_error;
    logic gain_clamp;
    logic view_dropped;
    logic kv_seq;
    logic stuck;
    logic sat;
    logic tag_err;
    logic orphan;
    logic no_trailer;
    logic long_view;
    logic short_view;
    logic missing;
    logic gap;
    logic crc_err;
  } events_t;

  localparam int unsigned EVENTS = $bits(events_t);
  localparam int unsigned EVT_MISSING = 2;

  // Configuration from the register block
  typedef struct packed {
    logic enable;
    logic track_enable;
    logic interp_enable;
    logic [CODE_W-1:0] sat_level;
    logic [4:0] stuck_views;
    logic [GAIN_W-1:0] gain_min;
    logic [GAIN_W-1:0] gain_max;
    cap_mode_e cap_mode;
    logic cap_set;
    logic [FRAMES_W-1:0] cap_frames;
    logic [FRAMES_W-1:0] cap_discard_limit;
    logic [DIST_W-1:0] dark_distance;
    logic [DIST_W-1:0] leak_threshold;
    logic [10:0] leak_count;
    logic [ACC_REJECT_W-1:0] reject_limit;
    logic [CODE_W-1:0] flat_target;
    logic [CODE_W-1:0] flat_min;
    logic [3:0] trk_shift;
    logic [7:0] trk_interval;
    logic [19:0] trk_ofs_limit;
    logic [19:0] trk_inj_limit;
    logic [SOFS_W-1:0] trk_ofs_step;
    logic [SGAIN_W-1:0] trk_gain_step;
    logic [SGAIN_W-1:0] trk_gain_min;
    logic [SGAIN_W-1:0] trk_gain_max;
    logic [CODE_W-1:0] trk_inj_target;
    logic [31:0] trk_inj_recip;
  } cfg_t;

  // Slice table word of every set
  localparam int unsigned SLICE_WORD_W = $bits(slice_word_t);

  // Reciprocal unit
  localparam int unsigned RECIP_IN_W = 32;
  localparam int unsigned RECIP_MANT_W = 25;
  localparam int unsigned RECIP_EXP_W = 5;
  localparam int unsigned RECIP_LAT = 10;

endpackage
