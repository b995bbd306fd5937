// Block costs and option choice

module vhc_pc_select_cost
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           predict_select_valid,
    // Header words, row lengths and close fields are the ring's business
    // verilator lint_off UNUSEDSIGNAL
    input pc_resid_item_t predict_select_item,
    // verilator lint_on UNUSEDSIGNAL

    output logic                      cost_ring_option_valid,
    output logic [   PC_OPTION_W-1:0] cost_ring_option,
    output logic                      cost_ring_block_short,
    output logic [PC_SHORT_LEN_W-1:0] cost_ring_short_len,
    output logic                      cost_ring_side_same
);

  localparam int unsigned NUM_CANDIDATES = PC_NUM_K + 1;
  localparam int unsigned LEVEL1_N = (NUM_CANDIDATES + 1) / 2;
  localparam int unsigned LEVEL2_N = (LEVEL1_N + 1) / 2;
  localparam int unsigned LEVEL3_N = (LEVEL2_N + 1) / 2;
  localparam int unsigned LEVEL4_N = (LEVEL3_N + 1) / 2;
  localparam int unsigned QUOTIENT_W = $clog2(PC_ESCAPE_Q);
  localparam int unsigned RAW_COST_SHIFT_HIGH = 4;
  localparam int unsigned RAW_COST_SHIFT_LOW = 3;
  localparam logic [PC_BLOCK_POS_W-1:0] LAST_POS = PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1);

  if (LEVEL3_N != 4) begin : g_tree_check
    $error("vhc_pc_select_cost: the comparison tree is laid out for 25 to 32 candidates");
  end

  if (PC_RAW_LEN != (1 << RAW_COST_SHIFT_HIGH) + (1 << RAW_COST_SHIFT_LOW)) begin : g_raw_check
    $error("vhc_pc_select_cost: RAW cost is formed as 16 n + 8 n");
  end

  typedef struct packed {
    logic [PC_COST_W-1:0]   cost;
    logic [PC_OPTION_W-1:0] option;
  } candidate_t;

  typedef struct packed {
    logic                      force_raw;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic [PC_COST_W-1:0]      raw_cost;
  } close_info_t;

  typedef struct packed {
    logic                      force_raw;
    logic                      zero;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      side_same;
  } block_info_t;

  // Keep the lower code unless the higher one is strictly cheaper
  function automatic candidate_t cheaper(candidate_t low, candidate_t high);
    return (high.cost < low.cost) ? high : low;
  endfunction

  // Input decode
  logic        [    PC_VALUE_W-1:0] mapped_in;
  logic                             sample_in;
  logic                             trailer_in;
  logic                             header_in;
  logic                             close_full_in;
  logic                             close_short_in;
  logic        [PC_BLOCK_LEN_W-1:0] close_len_in;
  logic        [ PC_CODE_LEN_W-1:0] length_in      [      PC_NUM_K];

  // Open view and block
  logic                             view_force_raw;
  logic                             block_open;
  logic        [PC_SHORT_LEN_W-1:0] block_fill;

  // Stage s1: codeword lengths
  logic                             sample_s1;
  logic                             first_s1;
  logic                             zero_s1;
  logic                             side_same_s1;
  logic        [ PC_CODE_LEN_W-1:0] length_s1      [      PC_NUM_K];
  logic                             close_s1;
  close_info_t                      close_info_s1;

  // Stage s2: block sums
  logic        [     PC_COST_W-1:0] cost_s2        [      PC_NUM_K];
  logic                             zero_s2;
  logic                             side_same_s2;
  logic                             close_s2;
  close_info_t                      close_info_s2;
  candidate_t                       level0_s2      [NUM_CANDIDATES];
  candidate_t                       level1_s2      [      LEVEL1_N];
  candidate_t                       level2_s2      [      LEVEL2_N];
  block_info_t                      block_info_s2;

  // Stage s3 and s4: comparison tree
  logic                             close_s3;
  block_info_t                      block_info_s3;
  candidate_t                       level2_s3      [      LEVEL2_N];
  candidate_t                       level3_s3      [      LEVEL3_N];
  candidate_t                       level4_s3      [      LEVEL4_N];
  logic                             close_s4;
  block_info_t                      block_info_s4;
  candidate_t                       level4_s4      [      LEVEL4_N];
  logic        [   PC_OPTION_W-1:0] winner_s4;

  // Decode input item
  assign mapped_in = predict_select_item.word[PC_VALUE_W-1:0];
  assign sample_in = predict_select_valid && (predict_select_item.kind == PC_KIND_SAMPLE);
  assign trailer_in = predict_select_valid && (predict_select_item.kind == PC_KIND_TRAILER);
  assign header_in = predict_select_valid && (predict_select_item.kind == PC_KIND_HEADER);
  assign close_full_in = sample_in && (predict_select_item.block_pos == LAST_POS);
  assign close_short_in = trailer_in && block_open;
  assign close_len_in   = close_short_in ? PC_BLOCK_LEN_W'(block_fill) : PC_BLOCK_LEN_W'(PC_BLOCK_LEN);

  // Measure each Rice codeword
  for (genvar k = 0; k < PC_NUM_K; k++) begin : g_length
    logic [PC_VALUE_W-1:0] quotient;

    assign quotient = mapped_in >> k;
    assign length_in[k] = (quotient >= PC_VALUE_W'(PC_ESCAPE_Q)) ? PC_CODE_LEN_W'(PC_ESCAPE_LEN)
        : PC_CODE_LEN_W'(quotient[QUOTIENT_W-1:0]) + PC_CODE_LEN_W'(k + 1);
  end

  // Follow view and block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_force_raw <= 1'b0;
    end else if (header_in) begin
      view_force_raw <= predict_select_item.force_raw;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= 1'b0;
      block_fill <= '0;
    end else if (sample_in) begin
      block_open <= !close_full_in;
      block_fill <= predict_select_item.block_pos + 1'b1;
    end else if (trailer_in) begin
      block_open <= 1'b0;
      block_fill <= '0;
    end
  end

  // Register lengths and block close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s1 <= 1'b0;
      close_s1  <= 1'b0;
    end else begin
      sample_s1 <= sample_in;
      close_s1  <= close_full_in || close_short_in;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_in) begin
      first_s1     <= predict_select_item.block_pos == '0;
      zero_s1      <= mapped_in == '0;
      side_same_s1 <= predict_select_item.side_same;
      length_s1    <= length_in;
    end
  end

  always_ff @(posedge clk) begin
    if (close_full_in || close_short_in) begin
      close_info_s1.force_raw <= view_force_raw;
      close_info_s1.block_short <= close_short_in;
      close_info_s1.short_len <= close_short_in ? block_fill : '0;
      close_info_s1.raw_cost    <= (PC_COST_W'(close_len_in) << RAW_COST_SHIFT_HIGH)
          + (PC_COST_W'(close_len_in) << RAW_COST_SHIFT_LOW);
    end
  end

  // Sum block costs
  // A full block closes with its sixteenth sample, so the choice starts one cycle after the
  // close is registered, when that sample's length is in the sums.
  for (genvar k = 0; k < PC_NUM_K; k++) begin : g_sum
    always_ff @(posedge clk) begin
      if (sample_s1) begin
        cost_s2[k] <= (first_s1 ? '0 : cost_s2[k]) + PC_COST_W'(length_s1[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_s1) begin
      zero_s2      <= zero_s1 && (first_s1 || zero_s2);
      side_same_s2 <= side_same_s1 && (first_s1 || side_same_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_s2 <= 1'b0;
    end else begin
      close_s2 <= close_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (close_s1) begin
      close_info_s2 <= close_info_s1;
    end
  end

  // Gather candidates in code order
  for (genvar k = 0; k < PC_NUM_K; k++) begin : g_candidate
    assign level0_s2[k] = '{cost: cost_s2[k], option: PC_OPTION_W'(k)};
  end
  assign level0_s2[PC_NUM_K] = '{cost: close_info_s2.raw_cost, option: PC_OPT_RAW};

  assign block_info_s2 = '{
          force_raw: close_info_s2.force_raw,
          zero: zero_s2 && side_same_s2,
          block_short: close_info_s2.block_short,
          short_len: close_info_s2.short_len,
          side_same: side_same_s2
      };

  // Compare levels 1 and 2
  for (genvar index = 0; index < LEVEL1_N; index++) begin : g_level1
    if (2 * index + 1 < NUM_CANDIDATES) begin : g_pair
      assign level1_s2[index] = cheaper(level0_s2[2*index], level0_s2[2*index+1]);
    end else begin : g_pass
      assign level1_s2[index] = level0_s2[2*index];
    end
  end

  for (genvar index = 0; index < LEVEL2_N; index++) begin : g_level2
    if (2 * index + 1 < LEVEL1_N) begin : g_pair
      assign level2_s2[index] = cheaper(level1_s2[2*index], level1_s2[2*index+1]);
    end else begin : g_pass
      assign level2_s2[index] = level1_s2[2*index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_s3 <= 1'b0;
    end else begin
      close_s3 <= close_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (close_s2) begin
      level2_s3     <= level2_s2;
      block_info_s3 <= block_info_s2;
    end
  end

  // Compare levels 3 and 4
  for (genvar index = 0; index < LEVEL3_N; index++) begin : g_level3
    if (2 * index + 1 < LEVEL2_N) begin : g_pair
      assign level3_s3[index] = cheaper(level2_s3[2*index], level2_s3[2*index+1]);
    end else begin : g_pass
      assign level3_s3[index] = level2_s3[2*index];
    end
  end

  for (genvar index = 0; index < LEVEL4_N; index++) begin : g_level4
    assign level4_s3[index] = cheaper(level3_s3[2*index], level3_s3[2*index+1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_s4 <= 1'b0;
    end else begin
      close_s4 <= close_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (close_s3) begin
      level4_s4     <= level4_s3;
      block_info_s4 <= block_info_s3;
    end
  end

  // Pick option
  assign winner_s4 = (level4_s4[1].cost < level4_s4[0].cost) ? level4_s4[1].option
      : level4_s4[0].option;

  assign cost_ring_option_valid = close_s4;
  assign cost_ring_option = block_info_s4.force_raw ? PC_OPT_RAW
      : block_info_s4.zero ? PC_OPT_ZERO : winner_s4;
  assign cost_ring_block_short = block_info_s4.block_short;
  assign cost_ring_short_len = block_info_s4.short_len;
  assign cost_ring_side_same = block_info_s4.side_same;

endmodule
