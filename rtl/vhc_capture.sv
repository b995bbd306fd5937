// Capture engines

module vhc_capture
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Registers and commands
    input  cfg_t                       ctrl_capture_cfg,
    input  logic                       ctrl_capture_arm,
    input  logic                       ctrl_capture_abort,
    output cap_state_e                 capture_ctrl_state,
    output cap_result_e                capture_ctrl_result,
    output logic        [FRAMES_W-1:0] capture_ctrl_accepted,
    output logic        [FRAMES_W-1:0] capture_ctrl_discarded,
    output events_t                    capture_ctrl_events,

    // Views and samples
    input events_t ingest_capture_events,
    input tap_t    correct_capture_tap,

    // Tables
    input  tbl_vec_t                 table_capture_pending,
    input  tbl_vec_t                 table_capture_valid,
    output logic                     capture_table_own,
    output logic                     capture_table_own_set,
    output chan_table_e              capture_table_own_table,
    output logic                     capture_table_wr_valid,
    output logic        [CHAN_W-1:0] capture_table_wr_chan,
    output logic        [  GAIN_W:0] capture_table_wr_data,
    output logic                     capture_table_done,
    output logic                     capture_table_prior_valid,
    output logic        [CHAN_W-1:0] capture_table_prior_chan,
    input  logic                     table_capture_prior_ready,
    input  logic                     table_capture_prior_rsp_valid,
    input  logic        [ OFS_W-1:0] table_capture_prior_rsp_offset
);

  localparam int unsigned DARK_TAG_W = CHAN_W + DIST_W + 11 + OFS_W + 1 + FRAMES_W;
  localparam int unsigned FLAT_TAG_W = CHAN_W + 1;
  localparam int unsigned RECIP_TAG_W = DARK_TAG_W;

  cfg_t                           engine_cfg;
  logic                           flat_mode;
  events_t                        sequence_events;
  events_t                        dark_ctrl_events;
  events_t                        flat_ctrl_events;

  logic                           capture_dark_frame;
  logic                           capture_flat_frame;
  logic                           dark_capture_leak;
  logic                           capture_dark_pass_start;
  logic                           capture_flat_pass_start;
  logic                           dark_capture_pass_done;
  logic                           flat_capture_pass_done;

  logic                           capture_accum_first;
  logic                           capture_accum_minimum;
  logic                           capture_accum_end_valid;
  logic                           capture_accum_commit;
  logic                           accum_capture_busy;

  logic                           dark_accum_valid;
  logic        [      CHAN_W-1:0] dark_accum_chan;
  logic                           dark_accum_include;
  logic                           dark_accum_reject;
  logic signed [   ACC_SUM_W-1:0] dark_accum_value;
  logic                           dark_accum_pass_valid;
  logic        [      CHAN_W-1:0] dark_accum_pass_chan;
  logic                           flat_accum_valid;
  logic        [      CHAN_W-1:0] flat_accum_chan;
  logic                           flat_accum_sticky;
  logic signed [   ACC_SUM_W-1:0] flat_accum_value;
  logic                           flat_accum_pass_valid;
  logic        [      CHAN_W-1:0] flat_accum_pass_chan;

  logic                           engine_accum_valid;
  logic        [      CHAN_W-1:0] engine_accum_chan;
  logic                           engine_accum_include;
  logic                           engine_accum_reject;
  logic                           engine_accum_sticky;
  logic signed [   ACC_SUM_W-1:0] engine_accum_value;
  logic                           engine_accum_pass_valid;
  logic        [      CHAN_W-1:0] engine_accum_pass_chan;
  logic                           accum_engine_pass_valid;
  logic        [      CHAN_W-1:0] accum_engine_pass_chan;
  logic signed [   ACC_SUM_W-1:0] accum_engine_pass_sum;
  logic        [ACC_REJECT_W-1:0] accum_engine_pass_count;
  logic                           accum_engine_pass_sticky;
  logic                           accum_dark_pass_valid;
  logic                           accum_flat_pass_valid;

  logic                           dark_recip_valid;
  logic        [  RECIP_IN_W-1:0] dark_recip_operand;
  logic        [  DARK_TAG_W-1:0] dark_recip_tag;
  logic                           flat_recip_valid;
  logic        [  RECIP_IN_W-1:0] flat_recip_operand;
  logic        [  FLAT_TAG_W-1:0] flat_recip_tag;
  logic                           capture_recip_valid;
  logic        [  RECIP_IN_W-1:0] capture_recip_operand;
  logic        [ RECIP_TAG_W-1:0] capture_recip_tag;
  logic                           recip_capture_valid;
  logic        [RECIP_MANT_W-1:0] recip_capture_mant;
  logic        [ RECIP_EXP_W-1:0] recip_capture_exp;
  logic        [ RECIP_TAG_W-1:0] recip_capture_tag;
  logic                           recip_dark_valid;
  logic                           recip_flat_valid;

  logic                           dark_table_wr_valid;
  logic        [      CHAN_W-1:0] dark_table_wr_chan;
  logic        [       OFS_W-1:0] dark_table_wr_data;
  logic                           flat_table_wr_valid;
  logic        [      CHAN_W-1:0] flat_table_wr_chan;
  flat_entry_t                    flat_table_wr_data;

  // Arm, frames, pass and status
  vhc_capture_ctrl #(
      .NUM_SETS(NUM_SETS)
  ) u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_capture_cfg       (ctrl_capture_cfg),
      .ctrl_capture_arm       (ctrl_capture_arm),
      .ctrl_capture_abort     (ctrl_capture_abort),
      .table_capture_pending  (table_capture_pending),
      .table_capture_valid    (table_capture_valid),
      .ingest_capture_events  (ingest_capture_events),
      .correct_capture_tap    (correct_capture_tap),
      .capture_engine_cfg     (engine_cfg),
      .capture_dark_frame     (capture_dark_frame),
      .capture_flat_frame     (capture_flat_frame),
      .dark_capture_leak      (dark_capture_leak),
      .capture_dark_pass_start(capture_dark_pass_start),
      .capture_flat_pass_start(capture_flat_pass_start),
      .dark_capture_pass_done (dark_capture_pass_done),
      .flat_capture_pass_done (flat_capture_pass_done),
      .capture_accum_first    (capture_accum_first),
      .capture_accum_minimum  (capture_accum_minimum),
      .capture_accum_end_valid(capture_accum_end_valid),
      .capture_accum_commit   (capture_accum_commit),
      .accum_capture_busy     (accum_capture_busy),
      .capture_table_own      (capture_table_own),
      .capture_table_own_set  (capture_table_own_set),
      .capture_table_own_table(capture_table_own_table),
      .capture_table_done     (capture_table_done),
      .capture_ctrl_state     (capture_ctrl_state),
      .capture_ctrl_result    (capture_ctrl_result),
      .capture_ctrl_accepted  (capture_ctrl_accepted),
      .capture_ctrl_discarded (capture_ctrl_discarded),
      .capture_events         (sequence_events)
  );

  // Dark frames and offset pass
  vhc_dark_capture #(
      .NUM_CONV(NUM_CONV),
      .TAG_W   (DARK_TAG_W)
  ) u_dark (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .capture_dark_cfg           (engine_cfg),
      .correct_dark_tap           (correct_capture_tap),
      .capture_dark_frame         (capture_dark_frame),
      .dark_capture_leak          (dark_capture_leak),
      .dark_accum_valid           (dark_accum_valid),
      .dark_accum_chan            (dark_accum_chan),
      .dark_accum_include         (dark_accum_include),
      .dark_accum_reject          (dark_accum_reject),
      .dark_accum_value           (dark_accum_value),
      .capture_dark_pass_start    (capture_dark_pass_start),
      .dark_capture_pass_done     (dark_capture_pass_done),
      .dark_accum_pass_valid      (dark_accum_pass_valid),
      .dark_accum_pass_chan       (dark_accum_pass_chan),
      .accum_dark_pass_valid      (accum_dark_pass_valid),
      .accum_dark_pass_chan       (accum_engine_pass_chan),
      .accum_dark_pass_sum        (accum_engine_pass_sum),
      .accum_dark_pass_count      (accum_engine_pass_count),
      .dark_table_prior_valid     (capture_table_prior_valid),
      .dark_table_prior_chan      (capture_table_prior_chan),
      .table_dark_prior_ready     (table_capture_prior_ready),
      .table_dark_prior_rsp_valid (table_capture_prior_rsp_valid),
      .table_dark_prior_rsp_offset(table_capture_prior_rsp_offset),
      .dark_recip_valid           (dark_recip_valid),
      .dark_recip_operand         (dark_recip_operand),
      .dark_recip_tag             (dark_recip_tag),
      .recip_dark_valid           (recip_dark_valid),
      .recip_dark_mant            (recip_capture_mant),
      .recip_dark_exp             (recip_capture_exp),
      .recip_dark_tag             (recip_capture_tag),
      .dark_table_wr_valid        (dark_table_wr_valid),
      .dark_table_wr_chan         (dark_table_wr_chan),
      .dark_table_wr_data         (dark_table_wr_data),
      .dark_ctrl_events           (dark_ctrl_events)
  );

  // Flat frames and gain pass
  vhc_flat_capture #(
      .NUM_CONV(NUM_CONV),
      .TAG_W   (FLAT_TAG_W)
  ) u_flat (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .capture_flat_cfg       (engine_cfg),
      .correct_flat_tap       (correct_capture_tap),
      .capture_flat_frame     (capture_flat_frame),
      .flat_accum_valid       (flat_accum_valid),
      .flat_accum_chan        (flat_accum_chan),
      .flat_accum_sticky      (flat_accum_sticky),
      .flat_accum_value       (flat_accum_value),
      .capture_flat_pass_start(capture_flat_pass_start),
      .flat_capture_pass_done (flat_capture_pass_done),
      .flat_accum_pass_valid  (flat_accum_pass_valid),
      .flat_accum_pass_chan   (flat_accum_pass_chan),
      .accum_flat_pass_valid  (accum_flat_pass_valid),
      .accum_flat_pass_chan   (accum_engine_pass_chan),
      .accum_flat_pass_sum    (accum_engine_pass_sum),
      .accum_flat_pass_sticky (accum_engine_pass_sticky),
      .flat_recip_valid       (flat_recip_valid),
      .flat_recip_operand     (flat_recip_operand),
      .flat_recip_tag         (flat_recip_tag),
      .recip_flat_valid       (recip_flat_valid),
      .recip_flat_mant        (recip_capture_mant),
      .recip_flat_exp         (recip_capture_exp),
      .recip_flat_tag         (recip_capture_tag[FLAT_TAG_W-1:0]),
      .flat_table_wr_valid    (flat_table_wr_valid),
      .flat_table_wr_chan     (flat_table_wr_chan),
      .flat_table_wr_data     (flat_table_wr_data),
      .flat_ctrl_events       (flat_ctrl_events)
  );

  // Route the engine of the armed mode to the shared units
  assign flat_mode = engine_cfg.cap_mode == CAP_FLAT;

  always_comb begin
    if (flat_mode) begin
      engine_accum_valid      = flat_accum_valid;
      engine_accum_chan       = flat_accum_chan;
      engine_accum_include    = 1'b1;
      engine_accum_reject     = 1'b0;
      engine_accum_sticky     = flat_accum_sticky;
      engine_accum_value      = flat_accum_value;
      engine_accum_pass_valid = flat_accum_pass_valid;
      engine_accum_pass_chan  = flat_accum_pass_chan;
      capture_recip_valid     = flat_recip_valid;
      capture_recip_operand   = flat_recip_operand;
      capture_recip_tag       = RECIP_TAG_W'(flat_recip_tag);
      capture_table_wr_valid  = flat_table_wr_valid;
      capture_table_wr_chan   = flat_table_wr_chan;
      capture_table_wr_data   = flat_table_wr_data;
    end else begin
      engine_accum_valid      = dark_accum_valid;
      engine_accum_chan       = dark_accum_chan;
      engine_accum_include    = dark_accum_include;
      engine_accum_reject     = dark_accum_reject;
      engine_accum_sticky     = 1'b0;
      engine_accum_value      = dark_accum_value;
      engine_accum_pass_valid = dark_accum_pass_valid;
      engine_accum_pass_chan  = dark_accum_pass_chan;
      capture_recip_valid     = dark_recip_valid;
      capture_recip_operand   = dark_recip_operand;
      capture_recip_tag       = dark_recip_tag;
      capture_table_wr_valid  = dark_table_wr_valid;
      capture_table_wr_chan   = dark_table_wr_chan;
      capture_table_wr_data   = (GAIN_W + 1)'(dark_table_wr_data);
    end
  end

  // Return pass reads and reciprocals to the engine of the armed mode only
  assign accum_dark_pass_valid = accum_engine_pass_valid && !flat_mode;
  assign accum_flat_pass_valid = accum_engine_pass_valid && flat_mode;
  assign recip_dark_valid = recip_capture_valid && !flat_mode;
  assign recip_flat_valid = recip_capture_valid && flat_mode;

  // Accumulator banks
  vhc_accum #(
      .NUM_CONV(NUM_CONV),
      .PASS_LAT(TBL_RD_LAT)
  ) u_accum (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .engine_accum_valid      (engine_accum_valid),
      .engine_accum_chan       (engine_accum_chan),
      .engine_accum_include    (engine_accum_include),
      .engine_accum_reject     (engine_accum_reject),
      .engine_accum_sticky     (engine_accum_sticky),
      .engine_accum_value      (engine_accum_value),
      .capture_accum_first     (capture_accum_first),
      .capture_accum_minimum   (capture_accum_minimum),
      .capture_accum_end_valid (capture_accum_end_valid),
      .capture_accum_commit    (capture_accum_commit),
      .engine_accum_pass_valid (engine_accum_pass_valid),
      .engine_accum_pass_chan  (engine_accum_pass_chan),
      .accum_engine_pass_valid (accum_engine_pass_valid),
      .accum_engine_pass_chan  (accum_engine_pass_chan),
      .accum_engine_pass_sum   (accum_engine_pass_sum),
      .accum_engine_pass_count (accum_engine_pass_count),
      .accum_engine_pass_sticky(accum_engine_pass_sticky),
      .accum_capture_busy      (accum_capture_busy)
  );

  // Shared reciprocal
  vhc_recip #(
      .TAG_W(RECIP_TAG_W)
  ) u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (capture_recip_valid),
      .in_operand(capture_recip_operand),
      .in_tag    (capture_recip_tag),
      .out_valid (recip_capture_valid),
      .out_mant  (recip_capture_mant),
      .out_exp   (recip_capture_exp),
      .out_tag   (recip_capture_tag)
  );

  // Merge unit events
  assign capture_ctrl_events = sequence_events | dark_ctrl_events | flat_ctrl_events;

endmodule
