// Photon-counting pile-up checker

module vhc_pcd_pileup_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned LATENCY          = 16,
    parameter int unsigned CURVE_READ_STAGE = 6
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ingest_pileup_valid,
    input pcd_in_item_t                         ingest_pileup_item,
    input logic                                 pileup_table_pixel_read,
    input logic                                 pileup_table_pixel_set,
    input logic             [   PCD_GEOM_W-1:0] pileup_table_pixel_index,
    input pcd_pixel_entry_t                     table_pileup_pixel_entry,
    input logic                                 pileup_table_curve_read,
    input logic                                 pileup_table_curve_set,
    input logic             [PCD_SEGMENT_W-1:0] pileup_table_curve_segment,
    input pcd_curve_word_t                      table_pileup_curve_word,
    input logic                                 pileup_repair_valid,
    input pcd_cp_item_t                         pileup_repair_item
);

  localparam int unsigned ENTRY_STAGE = PCD_PIXEL_READ_LATENCY;
  localparam int unsigned CURVE_STAGE = CURVE_READ_STAGE + PCD_CURVE_READ_LATENCY;
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned U_W = PCD_RATE_FULL_W - PCD_RATE_SHIFT;
  localparam logic [U_W-1:0] U_LIMIT = U_W'(1) << PCD_RATE_W;
  localparam longint GAIN_MAX = (longint'(1) << PCD_GAIN_W) - 1;
  localparam logic [PCD_FLAGS_W-1:0] CAUSE_FLAGS = PCD_FLAGS_W'(
      (1 << PCD_FLAG_BAD) | (1 << PCD_FLAG_SATURATED) | (1 << PCD_FLAG_ORDER)
      | (1 << PCD_FLAG_RANGE) | (1 << PCD_FLAG_NO_CAL));

  if (CURVE_STAGE >= LATENCY || ENTRY_STAGE >= CURVE_READ_STAGE) begin : g_stage_check
    $error("vhc_pcd_pileup_chk: read stages do not fit the latency");
  end

  logic                              reset_armed;
  logic                              reset_seen;
  logic                              checks_off;

  logic                              in_pixel;
  logic         [         LATENCY:1] seen_valid;
  pcd_in_item_t                      seen_item        [            1:LATENCY];
  logic         [       TOTAL_W-1:0] in_total;
  logic         [       TOTAL_W-1:0] out_total;
  logic         [       TOTAL_W-1:0] in_flight;

  // Only some fields of the entered items are read
  // verilator lint_off UNUSEDSIGNAL
  pcd_in_item_t                      entry_item;
  pcd_in_item_t                      curve_item;
  logic         [           U_W-1:0] curve_u;
  pcd_in_item_t                      out_entered;
  // verilator lint_on UNUSEDSIGNAL

  // Expected values, formed where the tables answer
  logic                              entry_bad;
  longint                            entry_product;
  logic         [           U_W-1:0] entry_u;
  logic                              bad_pipe         [ENTRY_STAGE+1:LATENCY];
  logic         [           U_W-1:0] u_pipe           [ENTRY_STAGE+1:LATENCY];
  longint                            curve_gain       [       PCD_THRESHOLDS];
  logic         [PCD_THRESHOLDS-1:0] curve_clamp_low;
  logic         [PCD_THRESHOLDS-1:0] curve_clamp_high;
  pcd_cp_t                           curve_cp;
  pcd_cp_t                           cp_pipe          [CURVE_STAGE+1:LATENCY];
  logic                              clamp_low_pipe   [CURVE_STAGE+1:LATENCY];
  logic                              clamp_high_pipe  [CURVE_STAGE+1:LATENCY];

  // Expected output item
  pcd_counts_t                       out_counts;
  logic                              out_pixel;
  logic                              out_range;
  logic         [   PCD_FLAGS_W-1:0] out_flags;
  pcd_cp_t                           out_identity;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign in_pixel   = ingest_pileup_valid && ingest_pileup_item.view.kind == PCD_KIND_PIXEL;

  // Follow every item through the fixed latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid <= '0;
      in_total   <= '0;
      out_total  <= '0;
    end else begin
      seen_valid <= {seen_valid[LATENCY-1:1], ingest_pileup_valid};
      in_total   <= in_total + TOTAL_W'(ingest_pileup_valid);
      out_total  <= out_total + TOTAL_W'(pileup_repair_valid);
    end
  end

  assign in_flight = in_total - out_total;

  always_ff @(posedge clk) begin
    seen_item[1] <= ingest_pileup_item;
    for (int stage = 2; stage <= LATENCY; stage++) begin
      seen_item[stage] <= seen_item[stage-1];
    end
  end

  // Form the rate index from the entry as the specification states
  assign entry_item = seen_item[ENTRY_STAGE];

  always_comb begin
    entry_bad = 1'b0;
    entry_product = 0;
    if (!entry_item.view.no_cal) begin
      entry_bad = table_pileup_pixel_entry.bad;
      entry_product = longint'(entry_item.data[PCD_COUNT_W-1:0])
          * longint'(table_pileup_pixel_entry.dead_time) * longint'(entry_item.rate_scale);
    end
    entry_u = U_W'(entry_product >>> PCD_RATE_SHIFT);
  end

  // Form the factor and the corrected counts from the curve word
  assign curve_item = seen_item[CURVE_STAGE];
  assign curve_u = u_pipe[CURVE_STAGE];

  always_comb begin
    for (int b = 0; b < PCD_THRESHOLDS; b++) begin
      curve_gain[b] = longint'(table_pileup_curve_word[b].base) * 256
          + longint'(table_pileup_curve_word[b].step) * longint'(curve_u[PCD_FRACTION_W-1:0]);
      curve_clamp_low[b] = curve_gain[b] < 0;
      curve_clamp_high[b] = curve_gain[b] > GAIN_MAX;
      if (curve_clamp_low[b]) begin
        curve_gain[b] = 0;
      end else if (curve_clamp_high[b]) begin
        curve_gain[b] = GAIN_MAX;
      end
      if (curve_item.view.no_cal) begin
        curve_gain[b] = longint'(PCD_GAIN_ONE);
      end
      curve_cp[b] = PCD_CP_W'((longint'(curve_item.data[b*PCD_COUNT_W+:PCD_COUNT_W])
          * curve_gain[b] + (longint'(1) << (PCD_CP_SHIFT - 1))) >>> PCD_CP_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    bad_pipe[ENTRY_STAGE+1] <= entry_bad;
    u_pipe[ENTRY_STAGE+1]   <= entry_u;
    for (int stage = ENTRY_STAGE + 2; stage <= LATENCY; stage++) begin
      bad_pipe[stage] <= bad_pipe[stage-1];
      u_pipe[stage]   <= u_pipe[stage-1];
    end
    cp_pipe[CURVE_STAGE+1] <= curve_cp;
    clamp_low_pipe[CURVE_STAGE+1] <= |curve_clamp_low && !curve_item.view.no_cal;
    clamp_high_pipe[CURVE_STAGE+1] <= |curve_clamp_high && !curve_item.view.no_cal;
    for (int stage = CURVE_STAGE + 2; stage <= LATENCY; stage++) begin
      cp_pipe[stage] <= cp_pipe[stage-1];
      clamp_low_pipe[stage] <= clamp_low_pipe[stage-1];
      clamp_high_pipe[stage] <= clamp_high_pipe[stage-1];
    end
  end

  // Expected flags and identity of the item leaving now
  assign out_entered = seen_item[LATENCY];
  assign out_counts  = pcd_counts_t'(out_entered.data);
  assign out_pixel   = out_entered.view.kind == PCD_KIND_PIXEL;
  assign out_range   = u_pipe[LATENCY] >= U_LIMIT;

  always_comb begin
    out_flags = '0;
    out_flags[PCD_FLAG_BAD] = bad_pipe[LATENCY];
    out_flags[PCD_FLAG_SATURATED] = out_entered.saturated;
    out_flags[PCD_FLAG_ORDER] = out_entered.order;
    out_flags[PCD_FLAG_RANGE] = out_range;
    out_flags[PCD_FLAG_NO_CAL] = out_entered.view.no_cal;
    for (int b = 0; b < PCD_THRESHOLDS; b++) begin
      out_identity[b] = PCD_CP_W'(out_counts[b]) << PCD_CP_FRAC;
    end
  end

  // Control known out of reset
  valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {pileup_repair_valid, pileup_table_pixel_read, pileup_table_curve_read}
  ));

  item_known :
  assert property (@(posedge clk) disable iff (checks_off) pileup_repair_valid |-> !$isunknown(
      pileup_repair_item
  ));

  pixel_read_known :
  assert property (@(posedge clk) disable iff (checks_off) pileup_table_pixel_read |-> !$isunknown(
      {pileup_table_pixel_set, pileup_table_pixel_index}
  ));

  curve_read_known :
  assert property (@(posedge clk) disable iff (checks_off) pileup_table_curve_read |-> !$isunknown(
      {pileup_table_curve_set, pileup_table_curve_segment}
  ));

  // Every item leaves once, in order, after the fixed latency
  fixed_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid == seen_valid[LATENCY]);

  items_conserved :
  assert property (@(posedge clk) disable iff (checks_off) in_flight == $countones(
      seen_valid
  ) && in_flight <= LATENCY);

  context_kept :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid |-> pileup_repair_item.view == out_entered.view
      && pileup_repair_item.data == out_entered.data);

  // Pixel table read in the item's cycle, with its set and index
  pixel_read_when :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_pixel_read == (in_pixel && !ingest_pileup_item.view.no_cal));

  pixel_read_address :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_pixel_read |-> pileup_table_pixel_set == ingest_pileup_item.view.set
      && pileup_table_pixel_index == ingest_pileup_item.view.index);

  // Curve read by segment u[15:8] for every calibrated pixel in range
  curve_read_when :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_curve_read == (seen_valid[CURVE_READ_STAGE]
      && seen_item[CURVE_READ_STAGE].view.kind == PCD_KIND_PIXEL
      && !seen_item[CURVE_READ_STAGE].view.no_cal && u_pipe[CURVE_READ_STAGE] < U_LIMIT));

  curve_read_address :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_curve_read |-> pileup_table_curve_set == seen_item[CURVE_READ_STAGE].view.set
      && pileup_table_curve_segment
      == u_pipe[CURVE_READ_STAGE][PCD_FRACTION_W+:PCD_SEGMENT_W]);

  // Flags and raw count of a pixel
  pixel_flags :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel |-> pileup_repair_item.flags == out_flags
      && pileup_repair_item.raw_count == out_counts[0]);

  flags_only_causes :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid |-> (pileup_repair_item.flags & ~CAUSE_FLAGS) == '0);

  // Identity while the set is not valid
  no_cal_identity :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && out_entered.view.no_cal
      |-> pileup_repair_item.cp == out_identity && pileup_repair_item.flags[PCD_FLAG_NO_CAL]
      && !pileup_repair_item.flags[PCD_FLAG_BAD] && !pileup_repair_item.flags[PCD_FLAG_RANGE]);

  // Corrected counts of every pixel in range
  corrected_counts :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && !out_range
      |-> pileup_repair_item.cp == cp_pipe[LATENCY]);

  range_not_formed :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && out_range |-> pileup_repair_item.cp == '0);

  // Cover the rate and factor extremes
  cover_out_of_range :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && out_range);

  cover_largest_index :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && u_pipe[LATENCY] == U_LIMIT - 1);

  cover_clamp_low :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && !out_range && clamp_low_pipe[LATENCY]);

  cover_clamp_high :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && !out_range && clamp_high_pipe[LATENCY]);

  cover_no_cal :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && out_entered.view.no_cal);

  cover_bad :
  cover property (@(posedge clk) disable iff (checks_off)
      pileup_repair_valid && out_pixel && bad_pipe[LATENCY]);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) pileup_repair_valid && $past(
      pileup_repair_valid
  ) && out_pixel);

endmodule
