// Photon-counting pile-up correction

module vhc_pcd_pileup
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ingest_pileup_valid,
    input pcd_in_item_t ingest_pileup_item,

    output logic                              pileup_table_pixel_read,
    output logic                              pileup_table_pixel_set,
    output logic             [PCD_GEOM_W-1:0] pileup_table_pixel_index,
    input  pcd_pixel_entry_t                  table_pileup_pixel_entry,

    output logic                                pileup_table_curve_read,
    output logic                                pileup_table_curve_set,
    output logic            [PCD_SEGMENT_W-1:0] pileup_table_curve_segment,
    input  pcd_curve_word_t                     table_pileup_curve_word,

    output logic         pileup_repair_valid,
    output pcd_cp_item_t pileup_repair_item
);

  // Stages: s0 reads the pixel table, s2 starts C0 x RATE_SCALE, s4 takes the registered entry
  // and starts the dead-time multiply, s6 reads the curve, s10 takes the registered curve word
  // and starts D x f, s12 clamps k, s13 starts C x k, s15 rounds and s16 drives the outputs.
  localparam int unsigned ENTRY_STAGE = 1 + PCD_PIXEL_READ_LATENCY;
  localparam int unsigned RATE_STAGE = ENTRY_STAGE - 2;
  localparam int unsigned INDEX_STAGE = ENTRY_STAGE + 2;
  localparam int unsigned CURVE_STAGE = INDEX_STAGE + 1 + PCD_CURVE_READ_LATENCY;
  localparam int unsigned GAIN_STAGE = CURVE_STAGE + 2;
  localparam int unsigned SCALE_STAGE = GAIN_STAGE + 1;
  localparam int unsigned ROUND_STAGE = SCALE_STAGE + 2;
  localparam int unsigned LATENCY = ROUND_STAGE + 1;

  localparam int unsigned COUNT_RATE_W = PCD_COUNT_W + PCD_RATE_SCALE_W;
  localparam int unsigned STEP_PRODUCT_W = PCD_CURVE_W + PCD_FRACTION_W;
  localparam int unsigned GAIN_SUM_W = PCD_GAIN_W + 2;
  localparam int unsigned SCALED_W = PCD_GAIN_W + PCD_COUNT_W;
  localparam logic signed [GAIN_SUM_W-1:0] GAIN_SUM_MAX = GAIN_SUM_W'((1 << PCD_GAIN_W) - 1);

  // Fields of an item that travel the whole pipeline
  typedef struct packed {
    pcd_context_t        view;
    logic                pixel;
    logic                saturated;
    logic                order;
    logic [PCD_IN_W-1:0] data;
  } carry_t;

  typedef logic [PCD_THRESHOLDS-1:0][PCD_CURVE_W-1:0] bases_t;

  logic                                   in_pixel;
  logic                                   in_calibrated;
  carry_t                                 in_carry;

  logic            [         LATENCY-1:1] stage_valid;
  carry_t                                 carry_pipe       [            1:ROUND_STAGE];
  logic            [PCD_RATE_SCALE_W-1:0] rate_scale_pipe  [             1:RATE_STAGE];

  // Rate index
  logic                                   rate_start_s2;
  logic                                   rate_valid_s4;
  logic            [    COUNT_RATE_W-1:0] count_rate_s4;
  logic            [ PCD_DEAD_TIME_W-1:0] dead_time_s4;
  logic                                   bad_pipe         [  ENTRY_STAGE:ROUND_STAGE];
  logic                                   index_valid_s6;

  // The product bits below the rate index are dropped by the shift
  // verilator lint_off UNUSEDSIGNAL
  logic            [ PCD_RATE_FULL_W-1:0] rate_full_s6;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   range_s6;
  logic                                   range_pipe       [INDEX_STAGE+1:ROUND_STAGE];
  logic            [  PCD_FRACTION_W-1:0] fraction_pipe    [INDEX_STAGE+1:CURVE_STAGE];

  // Pile-up factor
  pcd_curve_word_t                        curve_s10;
  bases_t                                 base_pipe        [ CURVE_STAGE+1:GAIN_STAGE];
  logic            [  PCD_THRESHOLDS-1:0] step_valid_s12;
  logic            [  STEP_PRODUCT_W-1:0] step_product_s12 [           PCD_THRESHOLDS];
  logic signed     [      GAIN_SUM_W-1:0] gain_sum_s12     [           PCD_THRESHOLDS];
  logic            [      PCD_GAIN_W-1:0] gain_s12         [           PCD_THRESHOLDS];
  logic            [      PCD_GAIN_W-1:0] gain_s13         [           PCD_THRESHOLDS];

  // Corrected counts
  pcd_counts_t                            counts_s13;
  logic            [  PCD_THRESHOLDS-1:0] scaled_valid_s15;
  logic            [        SCALED_W-1:0] scaled_s15       [           PCD_THRESHOLDS];
  pcd_cp_t                                cp_s15;
  carry_t                                 carry_s15;
  logic                                   pixel_s15;
  logic            [     PCD_FLAGS_W-1:0] flags_s15;
  pcd_cp_item_t                           item_s15;

  // Pick the pixels that need the tables
  assign in_pixel = ingest_pileup_valid && ingest_pileup_item.view.kind == PCD_KIND_PIXEL;
  assign in_calibrated = in_pixel && !ingest_pileup_item.view.no_cal;

  always_comb begin
    in_carry.view = ingest_pileup_item.view;
    in_carry.pixel = ingest_pileup_item.view.kind == PCD_KIND_PIXEL;
    in_carry.saturated = ingest_pileup_item.saturated;
    in_carry.order = ingest_pileup_item.order;
    in_carry.data = ingest_pileup_item.data;
  end

  // Read the pixel table
  assign pileup_table_pixel_read  = in_calibrated;
  assign pileup_table_pixel_set   = ingest_pileup_item.view.set;
  assign pileup_table_pixel_index = ingest_pileup_item.view.index;

  // Track item valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LATENCY-2:1], ingest_pileup_valid};
    end
  end

  // Carry the items
  always_ff @(posedge clk) begin
    if (ingest_pileup_valid) begin
      carry_pipe[1] <= in_carry;
      rate_scale_pipe[1] <= ingest_pileup_item.rate_scale;
    end
  end

  for (genvar stage = 2; stage <= ROUND_STAGE; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        carry_pipe[stage] <= carry_pipe[stage-1];
      end
    end
  end

  for (genvar stage = 2; stage <= RATE_STAGE; stage++) begin : g_rate_scale
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        rate_scale_pipe[stage] <= rate_scale_pipe[stage-1];
      end
    end
  end

  // Multiply C0 by RATE_SCALE while the entry is read
  assign rate_start_s2 = stage_valid[RATE_STAGE] && carry_pipe[RATE_STAGE].pixel;

  vhc_mul2 #(
      .A_W  (PCD_COUNT_W),
      .B_W  (PCD_RATE_SCALE_W),
      .PARTS(2)
  ) u_rate_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rate_start_s2),
      .a        (carry_pipe[RATE_STAGE].data[PCD_COUNT_W-1:0]),
      .b        (rate_scale_pipe[RATE_STAGE]),
      .out_valid(rate_valid_s4),
      .product  (count_rate_s4)
  );

  // Register the pixel entry, identity when the set is not valid
  always_ff @(posedge clk) begin
    if (stage_valid[ENTRY_STAGE-1]) begin
      if (carry_pipe[ENTRY_STAGE-1].pixel && !carry_pipe[ENTRY_STAGE-1].view.no_cal) begin
        dead_time_s4 <= table_pileup_pixel_entry.dead_time;
        bad_pipe[ENTRY_STAGE] <= table_pileup_pixel_entry.bad;
      end else begin
        dead_time_s4 <= '0;
        bad_pipe[ENTRY_STAGE] <= 1'b0;
      end
    end
  end

  // Multiply by DEAD_TIME, keeping the product whole
  vhc_mul2 #(
      .A_W  (COUNT_RATE_W),
      .B_W  (PCD_DEAD_TIME_W),
      .PARTS(2)
  ) u_dead_time_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rate_valid_s4),
      .a        (count_rate_s4),
      .b        (dead_time_s4),
      .out_valid(index_valid_s6),
      .product  (rate_full_s6)
  );

  // Split the rate index into segment and fraction
  assign range_s6 = |rate_full_s6[PCD_RATE_FULL_W-1:PCD_RATE_SHIFT+PCD_RATE_W];

  assign pileup_table_curve_read = index_valid_s6 && !range_s6
      && !carry_pipe[INDEX_STAGE].view.no_cal;
  assign pileup_table_curve_set = carry_pipe[INDEX_STAGE].view.set;
  assign pileup_table_curve_segment = rate_full_s6[PCD_RATE_SHIFT+PCD_FRACTION_W+:PCD_SEGMENT_W];

  always_ff @(posedge clk) begin
    if (index_valid_s6) begin
      range_pipe[INDEX_STAGE+1] <= range_s6;
      fraction_pipe[INDEX_STAGE+1] <= rate_full_s6[PCD_RATE_SHIFT+:PCD_FRACTION_W];
    end
  end

  // Delay the bad, range and fraction bits
  for (genvar stage = ENTRY_STAGE + 1; stage <= ROUND_STAGE; stage++) begin : g_bad
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        bad_pipe[stage] <= bad_pipe[stage-1];
      end
    end
  end

  for (genvar stage = INDEX_STAGE + 2; stage <= ROUND_STAGE; stage++) begin : g_range
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        range_pipe[stage] <= range_pipe[stage-1];
      end
    end
  end

  for (genvar stage = INDEX_STAGE + 2; stage <= CURVE_STAGE; stage++) begin : g_fraction
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        fraction_pipe[stage] <= fraction_pipe[stage-1];
      end
    end
  end

  // Register the curve word
  always_ff @(posedge clk) begin
    if (stage_valid[CURVE_STAGE-1]) begin
      curve_s10 <= table_pileup_curve_word;
    end
  end

  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_threshold
    // Multiply the step by the fraction
    vhc_mul2 #(
        .A_W     (PCD_CURVE_W),
        .B_W     (PCD_FRACTION_W),
        .A_SIGNED(1'b1),
        .PARTS   (2)
    ) u_step_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stage_valid[CURVE_STAGE] && carry_pipe[CURVE_STAGE].pixel),
        .a        (curve_s10[b].step),
        .b        (fraction_pipe[CURVE_STAGE]),
        .out_valid(step_valid_s12[b]),
        .product  (step_product_s12[b])
    );

    always_ff @(posedge clk) begin
      if (stage_valid[CURVE_STAGE]) begin
        base_pipe[CURVE_STAGE+1][b] <= curve_s10[b].base;
      end
    end

    for (genvar stage = CURVE_STAGE + 2; stage <= GAIN_STAGE; stage++) begin : g_base
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1]) begin
          base_pipe[stage][b] <= base_pipe[stage-1][b];
        end
      end
    end

    // Interpolate and clamp the factor
    assign gain_sum_s12[b] = $signed(
        {2'b00, base_pipe[GAIN_STAGE][b], {PCD_FRACTION_W{1'b0}}}
    ) + GAIN_SUM_W'($signed(
        step_product_s12[b]
    ));

    always_comb begin
      if (gain_sum_s12[b] < 0) begin
        gain_s12[b] = '0;
      end else if (gain_sum_s12[b] > GAIN_SUM_MAX) begin
        gain_s12[b] = '1;
      end else begin
        gain_s12[b] = gain_sum_s12[b][PCD_GAIN_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (step_valid_s12[b]) begin
        gain_s13[b] <= carry_pipe[GAIN_STAGE].view.no_cal ? PCD_GAIN_ONE : gain_s12[b];
      end
    end

    // Multiply the count by the factor
    vhc_mul2 #(
        .A_W  (PCD_GAIN_W),
        .B_W  (PCD_COUNT_W),
        .PARTS(2)
    ) u_scale_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stage_valid[SCALE_STAGE] && carry_pipe[SCALE_STAGE].pixel),
        .a        (gain_s13[b]),
        .b        (counts_s13[b]),
        .out_valid(scaled_valid_s15[b]),
        .product  (scaled_s15[b])
    );

    // Round to 11 fraction bits
    // An out-of-range pixel never read its curve, so its C' is forced to 0 rather than left to
    // whatever the curve port held.
    assign cp_s15[b] = scaled_valid_s15[b] && !range_pipe[ROUND_STAGE]
        ? scaled_s15[b][SCALED_W-1:PCD_CP_SHIFT] + PCD_CP_W'(scaled_s15[b][PCD_CP_SHIFT-1]) : '0;
  end

  assign counts_s13 = pcd_counts_t'(carry_pipe[SCALE_STAGE].data);

  // Assemble the output item
  assign carry_s15  = carry_pipe[ROUND_STAGE];
  assign pixel_s15  = carry_s15.pixel;

  always_comb begin
    flags_s15 = '0;
    flags_s15[PCD_FLAG_BAD] = bad_pipe[ROUND_STAGE];
    flags_s15[PCD_FLAG_SATURATED] = carry_s15.saturated;
    flags_s15[PCD_FLAG_ORDER] = carry_s15.order;
    flags_s15[PCD_FLAG_RANGE] = range_pipe[ROUND_STAGE];
    flags_s15[PCD_FLAG_NO_CAL] = carry_s15.view.no_cal;
  end

  always_comb begin
    item_s15.view = carry_s15.view;
    item_s15.data = carry_s15.data;
    item_s15.flags = pixel_s15 ? flags_s15 : '0;
    item_s15.raw_count = pixel_s15 ? carry_s15.data[PCD_COUNT_W-1:0] : '0;
    item_s15.cp = cp_s15;
  end

  // Register the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pileup_repair_valid <= 1'b0;
    end else begin
      pileup_repair_valid <= stage_valid[ROUND_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[ROUND_STAGE]) begin
      pileup_repair_item <= item_s15;
    end
  end

endmodule
