// Photon-counting charge-sharing matrix

module vhc_pcd_matrix
  import vhc_pcd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             stencil_matrix_valid,
    input  pcd_stencil_item_t                stencil_matrix_item,
    input  pcd_coef_set_t     [PCD_SETS-1:0] table_matrix_coefs,
    output logic                             matrix_egress_valid,
    output pcd_out_item_t                    matrix_egress_item,
    output logic                             matrix_ctrl_event_clipped
);

  // Stages: s1 holds the operands, s2 and s3 multiply, s4 and s5 add pairs, s6 subtracts the
  // neighbour terms and s7 rounds, saturates and drives the outputs.
  localparam int unsigned OPERAND_STAGE = 1;
  localparam int unsigned PRODUCT_STAGE = 3;
  localparam int unsigned LATENCY = 7;

  // Split each count into two slices, so each partial product is about a 16x16 multiply
  localparam int unsigned MUL_PARTS = 2;

  // Widths of the adder tree, each one bit wider than its operands
  localparam int unsigned CP_PRODUCT_W = PCD_COEF_W + PCD_CP_W;
  localparam int unsigned SUM_PRODUCT_W = PCD_COEF_W + PCD_SUM_W;
  localparam int unsigned CP_PAIR_W = CP_PRODUCT_W + 1;
  localparam int unsigned SUM_PAIR_W = SUM_PRODUCT_W + 1;
  localparam int unsigned CP_TOTAL_W = CP_PAIR_W + 1;
  localparam int unsigned SUM_TOTAL_W = SUM_PAIR_W + 1;
  localparam int unsigned ACC_W = PCD_ACC_W;
  localparam int unsigned HALF_W = ACC_W - PCD_Y_SHIFT + 1;
  localparam int unsigned ROUNDED_W = HALF_W - 1;
  localparam logic signed [PCD_Y_W-1:0] Y_MAX = {1'b0, {(PCD_Y_W - 1) {1'b1}}};
  localparam logic signed [PCD_Y_W-1:0] Y_MIN = {1'b1, {(PCD_Y_W - 1) {1'b0}}};

  if (SUM_TOTAL_W + 1 > ACC_W) begin : g_width_check
    $error("vhc_pcd_matrix: accumulator too narrow for the adder tree");
  end

  // Fields that pass the arithmetic unchanged
  typedef struct packed {
    pcd_context_t           view;
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    logic [PCD_IN_W-1:0]    data;
  } pass_t;

  typedef logic signed [CP_PRODUCT_W-1:0] cp_product_t;
  typedef logic signed [SUM_PRODUCT_W-1:0] sum_product_t;

  logic pixel_in;
  pcd_coef_set_t coefs_in;
  pass_t pass_in;

  // Pass-through pipeline, one entry per stage s1 to s7
  logic [LATENCY:1] item_valid_pipe;
  logic [LATENCY:1] pixel_valid_pipe;
  pass_t pass_pipe[LATENCY:1];

  // Stage s1: operands
  pcd_coef_set_t coefs_s1;
  pcd_cp_t cp_s1;
  pcd_sum_t sum_s1;

  // Stage s3: products
  logic [PCD_THRESHOLDS-1:0][PCD_THRESHOLDS-1:0] cp_product_valid_s3;
  logic [PCD_THRESHOLDS-1:0][PCD_THRESHOLDS-1:0] sum_product_valid_s3;
  cp_product_t cp_product_s3[PCD_THRESHOLDS][PCD_THRESHOLDS];
  sum_product_t sum_product_s3[PCD_THRESHOLDS][PCD_THRESHOLDS];
  logic products_valid_s3;

  // Stages s4 to s6: adder tree
  logic signed [CP_PAIR_W-1:0] cp_pair_s4[PCD_THRESHOLDS][2];
  logic signed [SUM_PAIR_W-1:0] sum_pair_s4[PCD_THRESHOLDS][2];
  logic signed [CP_TOTAL_W-1:0] cp_total_s5[PCD_THRESHOLDS];
  logic signed [SUM_TOTAL_W-1:0] sum_total_s5[PCD_THRESHOLDS];
  logic signed [ACC_W-1:0] acc_s6[PCD_THRESHOLDS];

  // Stage s7: rounding and saturation of the s6 sum, then outputs
  logic signed [HALF_W-1:0] half_s6[PCD_THRESHOLDS];
  logic signed [ROUNDED_W-1:0] rounded_s6[PCD_THRESHOLDS];
  logic [PCD_THRESHOLDS-1:0] clip_high_s6;
  logic [PCD_THRESHOLDS-1:0] clip_low_s6;
  pcd_y_t y_s6;
  pcd_y_t y_s7;
  logic clipped_s7;

  // Pick the view's coefficients
  // A view without calibration uses M = I and K = 0 whatever its set holds.
  assign pixel_in = stencil_matrix_valid && (stencil_matrix_item.view.kind == PCD_KIND_PIXEL);

  always_comb begin
    coefs_in = table_matrix_coefs[stencil_matrix_item.view.set];
    if (stencil_matrix_item.view.no_cal) begin
      coefs_in = '0;
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        coefs_in.m[b][b] = PCD_COEF_ONE;
      end
    end
  end

  assign pass_in = '{
          view: stencil_matrix_item.view,
          flags: stencil_matrix_item.flags,
          raw_count: stencil_matrix_item.raw_count,
          data: stencil_matrix_item.data
      };

  // Track items through every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_pipe  <= '0;
      pixel_valid_pipe <= '0;
    end else begin
      item_valid_pipe  <= {item_valid_pipe[LATENCY-1:1], stencil_matrix_valid};
      pixel_valid_pipe <= {pixel_valid_pipe[LATENCY-1:1], pixel_in};
    end
  end

  always_ff @(posedge clk) begin
    if (stencil_matrix_valid) begin
      pass_pipe[1] <= pass_in;
    end
  end

  for (genvar stage = 2; stage <= LATENCY; stage++) begin : g_pass
    always_ff @(posedge clk) begin
      if (item_valid_pipe[stage-1]) begin
        pass_pipe[stage] <= pass_pipe[stage-1];
      end
    end
  end

  // Register operands
  always_ff @(posedge clk) begin
    if (pixel_in) begin
      coefs_s1 <= coefs_in;
      cp_s1    <= stencil_matrix_item.cp;
      sum_s1   <= stencil_matrix_item.sum;
    end
  end

  // Multiply coefficients by counts and neighbour sums
  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_row
    for (genvar i = 0; i < PCD_THRESHOLDS; i++) begin : g_column
      vhc_mul2 #(
          .A_W     (PCD_COEF_W),
          .B_W     (PCD_CP_W),
          .A_SIGNED(1'b1),
          .PARTS   (MUL_PARTS)
      ) u_cp_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (pixel_valid_pipe[OPERAND_STAGE]),
          .a        (coefs_s1.m[b][i]),
          .b        (cp_s1[i]),
          .out_valid(cp_product_valid_s3[b][i]),
          .product  (cp_product_s3[b][i])
      );

      vhc_mul2 #(
          .A_W     (PCD_COEF_W),
          .B_W     (PCD_SUM_W),
          .A_SIGNED(1'b1),
          .PARTS   (MUL_PARTS)
      ) u_sum_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (pixel_valid_pipe[OPERAND_STAGE]),
          .a        (coefs_s1.k[b][i]),
          .b        (sum_s1[i]),
          .out_valid(sum_product_valid_s3[b][i]),
          .product  (sum_product_s3[b][i])
      );
    end
  end

  assign products_valid_s3 = (&cp_product_valid_s3) && (&sum_product_valid_s3);

  // Add product pairs
  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_tree
    always_ff @(posedge clk) begin
      if (products_valid_s3) begin
        cp_pair_s4[b][0]  <= CP_PAIR_W'(cp_product_s3[b][0]) + CP_PAIR_W'(cp_product_s3[b][1]);
        cp_pair_s4[b][1]  <= CP_PAIR_W'(cp_product_s3[b][2]) + CP_PAIR_W'(cp_product_s3[b][3]);
        sum_pair_s4[b][0] <= SUM_PAIR_W'(sum_product_s3[b][0]) + SUM_PAIR_W'(sum_product_s3[b][1]);
        sum_pair_s4[b][1] <= SUM_PAIR_W'(sum_product_s3[b][2]) + SUM_PAIR_W'(sum_product_s3[b][3]);
      end
    end

    // Add pair sums
    always_ff @(posedge clk) begin
      if (pixel_valid_pipe[PRODUCT_STAGE+1]) begin
        cp_total_s5[b]  <= CP_TOTAL_W'(cp_pair_s4[b][0]) + CP_TOTAL_W'(cp_pair_s4[b][1]);
        sum_total_s5[b] <= SUM_TOTAL_W'(sum_pair_s4[b][0]) + SUM_TOTAL_W'(sum_pair_s4[b][1]);
      end
    end

    // Subtract neighbour terms
    always_ff @(posedge clk) begin
      if (pixel_valid_pipe[PRODUCT_STAGE+2]) begin
        acc_s6[b] <= ACC_W'(cp_total_s5[b]) - ACC_W'(sum_total_s5[b]);
      end
    end

    // Round half up and saturate
    // Adding 2^20 and shifting by 21 equals adding 1 to the value shifted by 20 and halving
    // it, which leaves an increment of the upper bits in this stage instead of a full add.
    assign half_s6[b] = acc_s6[b][ACC_W-1:PCD_Y_SHIFT-1] + HALF_W'(1);
    assign rounded_s6[b] = half_s6[b][HALF_W-1:1];
    assign clip_high_s6[b] = !rounded_s6[b][ROUNDED_W-1] && (rounded_s6[b][ROUNDED_W-2:PCD_Y_W-1] != '0);
    assign clip_low_s6[b] = rounded_s6[b][ROUNDED_W-1] && (rounded_s6[b][ROUNDED_W-2:PCD_Y_W-1] != '1);

    always_comb begin
      if (clip_high_s6[b]) begin
        y_s6[b] = Y_MAX;
      end else if (clip_low_s6[b]) begin
        y_s6[b] = Y_MIN;
      end else begin
        y_s6[b] = rounded_s6[b][PCD_Y_W-1:0];
      end
    end
  end

  // Register outputs
  // Headers and trailers leave with zero counts and no clip flag.
  always_ff @(posedge clk) begin
    if (item_valid_pipe[LATENCY-1]) begin
      y_s7       <= pixel_valid_pipe[LATENCY-1] ? y_s6 : '0;
      clipped_s7 <= pixel_valid_pipe[LATENCY-1] && ((clip_high_s6 | clip_low_s6) != '0);
    end
  end

  assign matrix_egress_valid = item_valid_pipe[LATENCY];

  always_comb begin
    matrix_egress_item = '0;
    matrix_egress_item.view = pass_pipe[LATENCY].view;
    matrix_egress_item.flags = pass_pipe[LATENCY].flags;
    matrix_egress_item.flags[PCD_FLAG_CLIPPED] = clipped_s7;
    matrix_egress_item.raw_count = pass_pipe[LATENCY].raw_count;
    matrix_egress_item.y = y_s7;
    matrix_egress_item.data = pass_pipe[LATENCY].data;
  end

  assign matrix_ctrl_event_clipped = item_valid_pipe[LATENCY] && clipped_s7;

endmodule
