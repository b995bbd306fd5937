// Newton-Raphson reciprocal

module vhc_recip
  import vhc_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [  RECIP_IN_W-1:0] in_operand,
    input  logic [       TAG_W-1:0] in_tag,
    output logic                    out_valid,
    output logic [RECIP_MANT_W-1:0] out_mant,
    output logic [ RECIP_EXP_W-1:0] out_exp,
    output logic [       TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 10;

  // Number formats, widths and fraction bits
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned M_FRAC = 24;
  localparam int unsigned M_W = M_FRAC + 1;
  localparam int unsigned ROUND_POS = RECIP_IN_W - 2 - M_FRAC;
  localparam int unsigned KEEP_W = M_FRAC + 1;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned SEED_SPLIT = 5;
  localparam int unsigned D0_FRAC = 26;
  localparam int unsigned D0_W = 21;
  localparam int unsigned D0_SPLIT = 11;
  localparam int unsigned Y1_W = 24;
  localparam int unsigned Y1_SPLIT = 12;
  localparam int unsigned D1_FRAC = 30;
  localparam int unsigned D1_W = 18;
  localparam int unsigned D1_SPLIT = 9;
  localparam int unsigned OUT_FRAC = RECIP_MANT_W - 1;

  // Product alignment
  localparam int unsigned PROD_A_W = M_W + SEED_W;
  localparam int unsigned PROD_A_SHIFT = M_FRAC + SEED_W - D0_FRAC;
  localparam int unsigned PROD_B_W = SEED_W + D0_FRAC;
  localparam int unsigned PROD_B_SHIFT = PROD_B_W - Y1_W;
  localparam int unsigned PROD_C_W = M_W + Y1_W;
  localparam int unsigned PROD_C_SHIFT = M_FRAC + Y1_W - D1_FRAC;
  localparam int unsigned PROD_D_SHIFT = Y1_W + D1_FRAC - OUT_FRAC;
  localparam int unsigned PROD_D_W = PROD_D_SHIFT + RECIP_MANT_W;

  // Partial product widths
  localparam int unsigned PART_A_LOW_W = M_W + SEED_SPLIT;
  localparam int unsigned PART_A_HIGH_W = M_W + SEED_W - SEED_SPLIT;
  localparam int unsigned PART_B_LOW_W = SEED_W + D0_SPLIT;
  localparam int unsigned PART_B_HIGH_W = SEED_W + 1 + D0_W - D0_SPLIT;
  localparam int unsigned PART_C_LOW_W = M_W + Y1_SPLIT;
  localparam int unsigned PART_C_HIGH_W = M_W + Y1_W - Y1_SPLIT;
  localparam int unsigned PART_D_LOW_W = Y1_W + D1_SPLIT;
  localparam int unsigned PART_D_HIGH_W = Y1_W + 1 + D1_W - D1_SPLIT;

  // Rounding constants, half an LSB of each kept result
  localparam logic [PROD_A_W-1:0] ROUND_A = PROD_A_W'(1) << (PROD_A_SHIFT - 1);
  localparam logic [PROD_B_W-1:0] ROUND_B = PROD_B_W'(1) << (PROD_B_SHIFT - 1);
  localparam logic [PROD_C_W-1:0] ROUND_C = PROD_C_W'(1) << (PROD_C_SHIFT - 1);
  localparam logic [PROD_D_W-1:0] ROUND_D = PROD_D_W'(1) << (PROD_D_SHIFT - 1);

  typedef struct packed {
    logic [RECIP_EXP_W-1:0] exponent;
    logic [TAG_W-1:0]       tag;
  } side_t;

  if (STAGES != RECIP_LAT) begin : g_latency_check
    $error("vhc_recip: RECIP_LAT must equal the number of pipeline stages");
  end

  if (RECIP_IN_W != 2 ** RECIP_EXP_W) begin : g_width_check
    $error("vhc_recip: RECIP_IN_W must be 2 ** RECIP_EXP_W");
  end

  logic        [         STAGES:1] stage_valid;
  side_t                           stage_side           [1:STAGES];

  logic        [   RECIP_IN_W-1:0] normalized_s1;
  logic        [  RECIP_EXP_W-1:0] zero_count_s1;
  logic        [  RECIP_EXP_W-1:0] exponent_s1;
  logic                            unused_normalized_s1;
  logic        [       KEEP_W-1:0] keep_s1;

  logic        [      INDEX_W-1:0] index_s2;
  logic        [       SEED_W-1:0] seed_table_s2;
  logic        [          M_W-1:0] m_round_s2;
  logic        [       M_FRAC-1:0] m_frac_s2;
  logic        [       SEED_W-1:0] seed_s2;

  logic        [       M_FRAC-1:0] m_frac_s3;
  logic        [       SEED_W-1:0] seed_s3;
  logic        [ PART_A_LOW_W-1:0] part_a_low_s3;
  logic        [PART_A_HIGH_W-1:0] part_a_high_s3;

  logic        [     PROD_A_W-1:0] product_a_s4;
  logic        [       M_FRAC-1:0] m_frac_s4;
  logic        [       SEED_W-1:0] seed_s4;
  logic        [         D0_W-1:0] d0_s4;

  logic signed [         SEED_W:0] seed_signed_s5;
  logic signed [D0_W-D0_SPLIT-1:0] d0_high_s5;
  logic        [       M_FRAC-1:0] m_frac_s5;
  logic        [       SEED_W-1:0] seed_s5;
  logic        [ PART_B_LOW_W-1:0] part_b_low_s5;
  logic signed [PART_B_HIGH_W-1:0] part_b_high_s5;

  logic        [     PROD_B_W-1:0] product_b_s6;
  logic        [       M_FRAC-1:0] m_frac_s6;
  logic        [         Y1_W-1:0] y1_s6;

  logic        [         Y1_W-1:0] y1_s7;
  logic        [ PART_C_LOW_W-1:0] part_c_low_s7;
  logic        [PART_C_HIGH_W-1:0] part_c_high_s7;

  logic        [     PROD_C_W-1:0] product_c_s8;
  logic        [         Y1_W-1:0] y1_s8;
  logic        [         D1_W-1:0] d1_s8;

  logic signed [           Y1_W:0] y1_signed_s9;
  logic signed [D1_W-D1_SPLIT-1:0] d1_high_s9;
  logic        [         Y1_W-1:0] y1_s9;
  logic        [ PART_D_LOW_W-1:0] part_d_low_s9;
  logic signed [PART_D_HIGH_W-1:0] part_d_high_s9;

  logic        [     PROD_D_W-1:0] product_d_s10;
  logic        [ RECIP_MANT_W-1:0] mant_s10;

  // Advance valid and side band
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_side[1] <= '{exponent: exponent_s1, tag: in_tag};
    end
  end

  for (genvar stage = 2; stage <= STAGES; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        stage_side[stage] <= stage_side[stage-1];
      end
    end
  end

  // Stage 1: normalize by leading-zero count, halving the span at each step
  for (genvar step = 0; step < RECIP_EXP_W; step++) begin : g_normalize
    localparam int unsigned SPAN = 2 ** (RECIP_EXP_W - 1 - step);
    logic [RECIP_IN_W-1:0] value_in;
    logic [RECIP_IN_W-1:0] value_out;
    logic                  zero_lead;

    if (step == 0) begin : g_first
      assign value_in = in_operand;
    end else begin : g_next
      assign value_in = g_normalize[step-1].value_out;
    end

    assign zero_lead = value_in[RECIP_IN_W-1-:SPAN] == '0;
    assign value_out = zero_lead ? value_in << SPAN : value_in;
  end

  for (genvar step = 0; step < RECIP_EXP_W; step++) begin : g_zero_count
    assign zero_count_s1[RECIP_EXP_W-1-step] = g_normalize[step].zero_lead;
  end

  assign normalized_s1 = g_normalize[RECIP_EXP_W-1].value_out;
  assign exponent_s1 = RECIP_EXP_W'(RECIP_IN_W - 1) - zero_count_s1;

  // Drop the leading one and the bits below the rounding position
  assign unused_normalized_s1 = ^{normalized_s1[RECIP_IN_W-1], normalized_s1[ROUND_POS-1:0]};

  always_ff @(posedge clk) begin
    if (in_valid) begin
      keep_s1 <= normalized_s1[RECIP_IN_W-2:ROUND_POS];
    end
  end

  // Stage 2: seed lookup and mantissa rounding
  // The seed is indexed before rounding, so a carry into the next interval keeps the lower seed.
  assign index_s2 = keep_s1[KEEP_W-1-:INDEX_W];

  vhc_recip_seed u_seed (
      .index(index_s2),
      .seed (seed_table_s2)
  );

  assign m_round_s2 = M_W'(keep_s1[KEEP_W-1:1]) + M_W'(keep_s1[0]);

  // Saturate a mantissa that rounds up to 2.0, which costs less than half an LSB
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      m_frac_s2 <= m_round_s2[M_FRAC] ? '1 : m_round_s2[M_FRAC-1:0];
      seed_s2   <= seed_table_s2;
    end
  end

  // Stage 3: partial products of m * y0
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      m_frac_s3 <= m_frac_s2;
      seed_s3 <= seed_s2;
      part_a_low_s3 <= PART_A_LOW_W'({1'b1, m_frac_s2}) * PART_A_LOW_W'(seed_s2[SEED_SPLIT-1:0]);
      part_a_high_s3 <= PART_A_HIGH_W'({1'b1, m_frac_s2}) *
          PART_A_HIGH_W'(seed_s2[SEED_W-1:SEED_SPLIT]);
    end
  end

  // Stage 4: sum and round d0 = m * y0 - 1
  assign product_a_s4 = PROD_A_W'(part_a_low_s3) + (PROD_A_W'(part_a_high_s3) << SEED_SPLIT);

  // Keep only the low bits of the rounded product because m * y0 lies within 2^-6 of one.
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      m_frac_s4 <= m_frac_s3;
      seed_s4   <= seed_s3;
      d0_s4     <= D0_W'((product_a_s4 + ROUND_A) >> PROD_A_SHIFT);
    end
  end

  // Stage 5: partial products of y0 * d0
  assign seed_signed_s5 = $signed({1'b0, seed_s4});
  assign d0_high_s5 = $signed(d0_s4[D0_W-1:D0_SPLIT]);

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      m_frac_s5 <= m_frac_s4;
      seed_s5 <= seed_s4;
      part_b_low_s5 <= PART_B_LOW_W'(seed_s4) * PART_B_LOW_W'(d0_s4[D0_SPLIT-1:0]);
      part_b_high_s5 <= PART_B_HIGH_W'(seed_signed_s5) * PART_B_HIGH_W'(d0_high_s5);
    end
  end

  // Stage 6: sum and round y1 = y0 - y0 * d0
  assign product_b_s6 = ($unsigned(
      PROD_B_W'(part_b_high_s5)
  ) << D0_SPLIT) + PROD_B_W'(part_b_low_s5);

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      m_frac_s6 <= m_frac_s5;
      y1_s6 <= Y1_W'(((PROD_B_W'(seed_s5) << D0_FRAC) - product_b_s6 + ROUND_B) >> PROD_B_SHIFT);
    end
  end

  // Stage 7: partial products of m * y1
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      y1_s7 <= y1_s6;
      part_c_low_s7 <= PART_C_LOW_W'({1'b1, m_frac_s6}) * PART_C_LOW_W'(y1_s6[Y1_SPLIT-1:0]);
      part_c_high_s7 <= PART_C_HIGH_W'({1'b1, m_frac_s6}) * PART_C_HIGH_W'(y1_s6[Y1_W-1:Y1_SPLIT]);
    end
  end

  // Stage 8: sum and round d1 = m * y1 - 1
  assign product_c_s8 = PROD_C_W'(part_c_low_s7) + (PROD_C_W'(part_c_high_s7) << Y1_SPLIT);

  // Keep only the low bits of the rounded product because m * y1 lies within 2^-13 of one.
  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      y1_s8 <= y1_s7;
      d1_s8 <= D1_W'((product_c_s8 + ROUND_C) >> PROD_C_SHIFT);
    end
  end

  // Stage 9: partial products of y1 * d1
  assign y1_signed_s9 = $signed({1'b0, y1_s8});
  assign d1_high_s9   = $signed(d1_s8[D1_W-1:D1_SPLIT]);

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      y1_s9 <= y1_s8;
      part_d_low_s9 <= PART_D_LOW_W'(y1_s8) * PART_D_LOW_W'(d1_s8[D1_SPLIT-1:0]);
      part_d_high_s9 <= PART_D_HIGH_W'(y1_signed_s9) * PART_D_HIGH_W'(d1_high_s9);
    end
  end

  // Stage 10: sum y2 = y1 - y1 * d1 and round it to the output mantissa
  assign product_d_s10 = ($unsigned(
      PROD_D_W'(part_d_high_s9)
  ) << D1_SPLIT) + PROD_D_W'(part_d_low_s9);

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      mant_s10 <= RECIP_MANT_W'(((PROD_D_W'(y1_s9) << D1_FRAC) - product_d_s10 + ROUND_D) >>
                                PROD_D_SHIFT);
    end
  end

  // Drive outputs
  assign out_valid = stage_valid[STAGES];
  assign out_mant  = mant_s10;
  assign out_exp   = stage_side[STAGES].exponent;
  assign out_tag   = stage_side[STAGES].tag;

endmodule
