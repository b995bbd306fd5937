// Correction datapath checker

module vhc_correct_chk
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned LATENCY  = 14,
    parameter int unsigned CREDIT_W = 10
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ingest_correct_valid,
    input beat_t                      ingest_correct_beat,
    input logic                       correct_ingest_ready,
    input tbl_rd_req_t                correct_table_req,
    input logic                       response_set,
    input logic                       correct_egress_valid,
    input out_beat_t                  correct_egress_beat,
    input logic                       egress_correct_credit,
    input tap_t                       correct_engine_tap,
    input events_t                    correct_ctrl_events,
    input logic        [CREDIT_W-1:0] credit_count,
    input logic                       response_valid,
    input beat_kind_e                 response_kind
);

  localparam int TOTAL_W = 32;
  localparam logic [CREDIT_W-1:0] CREDITS = CREDIT_W'(EGRESS_FIFO_DEPTH);

  typedef struct packed {
    beat_kind_e        kind;
    logic [CHAN_W-1:0] chan;
    logic [31:0]       data;
  } expected_t;

  logic                      ingest_accept;
  logic                      out_of_reset;
  logic        [TOTAL_W-1:0] accepted_total;
  logic        [TOTAL_W-1:0] delivered_total;
  logic        [TOTAL_W-1:0] returned_total;
  logic                      request_any;
  events_t                   gain_clamp_only;
  logic        [LATENCY-1:0] expected_valid;
  expected_t                 expected        [LATENCY];
  expected_t                 expected_out;
  out_smp_t                  egress_sample;
  // Only the reserved field of the trailer is checked here
  // verilator lint_off UNUSEDSIGNAL
  trl_status_t               egress_trailer;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [   DIFF_W:0] tap_offset;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic                      reset_armed;
  logic                      reset_seen;
  logic                      checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign ingest_accept = ingest_correct_valid && correct_ingest_ready;
  assign request_any = correct_table_req.sample || correct_table_req.header
      || correct_table_req.trailer;
  assign egress_sample = out_smp_t'(correct_egress_beat.data);
  assign egress_trailer = trl_status_t'(correct_egress_beat.data);
  assign tap_offset = (DIFF_W + 1)'(correct_engine_tap.x_sofs) - (DIFF_W + 1)'(correct_engine_tap.diff);

  always_comb begin
    gain_clamp_only = '0;
    gain_clamp_only.gain_clamp = 1'b1;
  end

  // Delay accepted beats by the pipeline latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid <= '0;
    end else begin
      expected_valid <= {expected_valid[LATENCY-2:0], ingest_accept};
    end
  end

  always_ff @(posedge clk) begin
    expected[0] <= '{
        kind: ingest_correct_beat.kind,
        chan: ingest_correct_beat.chan,
        data: ingest_correct_beat.data
    };
    for (int stage = 1; stage < LATENCY; stage++) begin
      expected[stage] <= expected[stage-1];
    end
  end

  assign expected_out = expected[LATENCY-1];

  // Count beats and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_total <= '0;
    end else if (ingest_accept) begin
      accepted_total <= accepted_total + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_total <= '0;
    end else if (correct_egress_valid) begin
      delivered_total <= delivered_total + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_total <= '0;
    end else if (egress_correct_credit) begin
      returned_total <= returned_total + 1'b1;
    end
  end

  // Control known out of reset
  ingest_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ingest_correct_valid));

  ingest_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) ingest_correct_valid |-> !$isunknown(
      ingest_correct_beat
  ));

  ready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(correct_ingest_ready));

  egress_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(correct_egress_valid));

  egress_beat_known :
  assert property (@(posedge clk) disable iff (checks_off) correct_egress_valid |-> !$isunknown(
      correct_egress_beat
  ));

  credit_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(egress_correct_credit));

  request_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(correct_table_req));

  tap_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      correct_engine_tap.valid
  ) && (correct_engine_tap.valid -> !$isunknown(
      correct_engine_tap
  )));

  events_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(correct_ctrl_events));

  // Input FIFO holds its head until taken
  ingest_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid && !correct_ingest_ready |=> ingest_correct_valid && $stable(
      ingest_correct_beat
  ));

  ingest_kind_defined :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_correct_valid |-> ingest_correct_beat.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});

  // Credits stay within the output FIFO
  credits_in_range :
  assert property (@(posedge clk) disable iff (checks_off) credit_count <= CREDITS);

  accept_needs_credit :
  assert property (@(posedge clk) disable iff (checks_off) ingest_accept |-> credit_count != '0);

  credit_needs_outstanding :
  assert property (@(posedge clk) disable iff (checks_off)
      egress_correct_credit && !ingest_accept |-> credit_count != CREDITS);

  credits_match_transfers :
  assert property (@(posedge clk) disable iff (checks_off)
      accepted_total - returned_total == TOTAL_W'(CREDITS - credit_count));

  ready_matches_credits :
  assert property (@(posedge clk) disable iff (checks_off)
      out_of_reset |-> correct_ingest_ready == (credit_count != '0));

  // Every accepted beat leaves once, in order, after a fixed delay
  beat_leaves :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid == expected_valid[LATENCY-1]);

  beat_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid |-> correct_egress_beat.kind == expected_out.kind
      && correct_egress_beat.chan == expected_out.chan);

  beats_in_flight :
  assert property (@(posedge clk) disable iff (checks_off) accepted_total - delivered_total <= LATENCY);

  header_passes :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_HEADER
      |-> correct_egress_beat.data == expected_out.data);

  // Table request follows the accepted beat
  request_idle :
  assert property (@(posedge clk) disable iff (checks_off) !$past(
      ingest_accept
  ) |-> correct_table_req == '0);

  request_one_kind :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {correct_table_req.sample, correct_table_req.header, correct_table_req.trailer}
  ));

  request_matches_beat :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      ingest_accept
  ) |-> correct_table_req.chan == $past(
      ingest_correct_beat.chan
  ) && correct_table_req.sample == ($past(
      ingest_correct_beat.kind
  ) == BEAT_SAMPLE) && correct_table_req.header == ($past(
      ingest_correct_beat.kind
  ) == BEAT_HEADER) && correct_table_req.trailer == ($past(
      ingest_correct_beat.kind
  ) == BEAT_TRAILER));

  request_slice_first :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.slice == (correct_table_req.sample
      && correct_table_req.chan[LOCAL_W-1:0] == '0));

  if (NUM_SETS == 1) begin : g_single_set
    request_set_zero :
    assert property (@(posedge clk) disable iff (checks_off) correct_table_req.set == 1'b0);
  end

  // Response lands with its beat
  response_has_beat :
  assert property (@(posedge clk) disable iff (checks_off) request_any |-> ##TBL_RD_LAT response_valid);

  response_has_request :
  assert property (@(posedge clk) disable iff (checks_off) response_valid |-> $past(
      request_any, TBL_RD_LAT
  ));

  response_header :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.header |-> ##TBL_RD_LAT response_kind == BEAT_HEADER
      && response_set == $past(
      correct_table_req.set, TBL_RD_LAT
  ));

  response_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.trailer |-> ##TBL_RD_LAT response_kind == BEAT_TRAILER);

  response_sample :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.sample |-> ##TBL_RD_LAT response_kind == BEAT_SAMPLE);

  // Tap mirrors the output beat
  tap_valid_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_engine_tap.valid == correct_egress_valid);

  tap_beat_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid |-> correct_engine_tap.kind == correct_egress_beat.kind
      && correct_engine_tap.chan == correct_egress_beat.chan);

  tap_sample_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_SAMPLE
      |-> egress_sample.value == correct_engine_tap.value
      && egress_sample.flags == correct_engine_tap.flags);

  tap_offset_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_SAMPLE
      |-> tap_offset >= 0 && tap_offset < (DIFF_W + 1)'(2 ** OFS_W));

  tap_trailer_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_TRAILER
      |-> correct_egress_beat.data == correct_engine_tap.status);

  // Output flags
  sat_out_at_limit :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_SAMPLE && egress_sample.flags.sat_out
      |-> egress_sample.value == {1'b0, {(OUT_W - 1) {1'b1}}}
      || egress_sample.value == {1'b1, {(OUT_W - 1) {1'b0}}});

  no_interp_flags :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_SAMPLE
      |-> !egress_sample.flags.interp && !egress_sample.flags.interp_fail);

  trailer_reserved_zero :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_egress_valid && correct_egress_beat.kind == BEAT_TRAILER
      |-> egress_trailer.reserved == '0);

  // Events
  own_events_only :
  assert property (@(posedge clk) disable iff (checks_off)
      (correct_ctrl_events & ~gain_clamp_only) == '0);

  gain_clamp_marks_bad :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_ctrl_events.gain_clamp |-> correct_egress_valid
      && correct_egress_beat.kind == BEAT_SAMPLE && egress_sample.flags.bad);

endmodule
