// Photon-counting matrix row

module vhc_pcd_matrix_row
  import vhc_pcd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             matrix_row_pixel_valid_s1,
    input  pcd_coef_t   [PCD_THRESHOLDS-1:0] matrix_row_m_s1,
    input  pcd_coef_t   [PCD_THRESHOLDS-1:0] matrix_row_k_s1,
    input  pcd_cp_t                          matrix_row_cp_s1,
    input  pcd_sum_t                         matrix_row_sum_s1,
    input  logic                             matrix_row_pixel_valid_s4,
    input  logic                             matrix_row_pixel_valid_s5,
    input  logic                             matrix_row_item_valid_s6,
    input  logic                             matrix_row_pixel_valid_s6,
    output logic signed [       PCD_Y_W-1:0] row_matrix_y_s7,
    output logic                             row_matrix_clip_s7
);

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
    $error("vhc_pcd_matrix_row: accumulator too narrow for the adder tree");
  end

  typedef logic signed [CP_PRODUCT_W-1:0] cp_product_t;
  typedef logic signed [SUM_PRODUCT_W-1:0] sum_product_t;

  // Stage s3: products
  logic [PCD_THRESHOLDS-1:0] cp_product_valid_s3;
  logic [PCD_THRESHOLDS-1:0] sum_product_valid_s3;
  cp_product_t cp_product_s3[PCD_THRESHOLDS];
  sum_product_t sum_product_s3[PCD_THRESHOLDS];
  logic products_valid_s3;

  // Stages s4 to s6: adder tree
  logic signed [CP_PAIR_W-1:0] cp_pair_s4[2];
  logic signed [SUM_PAIR_W-1:0] sum_pair_s4[2];
  logic signed [CP_TOTAL_W-1:0] cp_total_s5;
  logic signed [SUM_TOTAL_W-1:0] sum_total_s5;
  // The rounding drops the low bits of the sum
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ACC_W-1:0] acc_s6;
  // verilator lint_on UNUSEDSIGNAL

  // Stage s7: rounding and saturation of the s6 sum, then outputs
  // The halving drops the low bit of the rounded sum
  // verilator lint_off UNUSEDSIGNAL
  logic signed [HALF_W-1:0] half_s6;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ROUNDED_W-1:0] rounded_s6;
  logic clip_high_s6;
  logic clip_low_s6;
  logic signed [PCD_Y_W-1:0] y_s6;

  // Multiply coefficients by counts and neighbour sums
  for (genvar i = 0; i < PCD_THRESHOLDS; i++) begin : g_column
    vhc_mul2 #(
        .A_W     (PCD_COEF_W),
        .B_W     (PCD_CP_W),
        .A_SIGNED(1'b1),
        .PARTS   (MUL_PARTS)
    ) u_cp_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (matrix_row_pixel_valid_s1),
        .a        (matrix_row_m_s1[i]),
        .b        (matrix_row_cp_s1[i]),
        .out_valid(cp_product_valid_s3[i]),
        .product  (cp_product_s3[i])
    );

    vhc_mul2 #(
        .A_W     (PCD_COEF_W),
        .B_W     (PCD_SUM_W),
        .A_SIGNED(1'b1),
        .PARTS   (MUL_PARTS)
    ) u_sum_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (matrix_row_pixel_valid_s1),
        .a        (matrix_row_k_s1[i]),
        .b        (matrix_row_sum_s1[i]),
        .out_valid(sum_product_valid_s3[i]),
        .product  (sum_product_s3[i])
    );
  end

  assign products_valid_s3 = (&cp_product_valid_s3) && (&sum_product_valid_s3);

  // Add product pairs
  always_ff @(posedge clk) begin
    if (products_valid_s3) begin
      cp_pair_s4[0]  <= CP_PAIR_W'(cp_product_s3[0]) + CP_PAIR_W'(cp_product_s3[1]);
      cp_pair_s4[1]  <= CP_PAIR_W'(cp_product_s3[2]) + CP_PAIR_W'(cp_product_s3[3]);
      sum_pair_s4[0] <= SUM_PAIR_W'(sum_product_s3[0]) + SUM_PAIR_W'(sum_product_s3[1]);
      sum_pair_s4[1] <= SUM_PAIR_W'(sum_product_s3[2]) + SUM_PAIR_W'(sum_product_s3[3]);
    end
  end

  // Add pair sums
  always_ff @(posedge clk) begin
    if (matrix_row_pixel_valid_s4) begin
      cp_total_s5  <= CP_TOTAL_W'(cp_pair_s4[0]) + CP_TOTAL_W'(cp_pair_s4[1]);
      sum_total_s5 <= SUM_TOTAL_W'(sum_pair_s4[0]) + SUM_TOTAL_W'(sum_pair_s4[1]);
    end
  end

  // Subtract neighbour terms
  always_ff @(posedge clk) begin
    if (matrix_row_pixel_valid_s5) begin
      acc_s6 <= ACC_W'(cp_total_s5) - ACC_W'(sum_total_s5);
    end
  end

  // Round half up and saturate
  // Adding 2^20 and shifting by 21 equals adding 1 to the value shifted by 20 and halving
  // it, which leaves an increment of the upper bits in this stage instead of a full add.
  assign half_s6 = acc_s6[ACC_W-1:PCD_Y_SHIFT-1] + HALF_W'(1);
  assign rounded_s6 = half_s6[HALF_W-1:1];
  assign clip_high_s6 = !rounded_s6[ROUNDED_W-1] && (rounded_s6[ROUNDED_W-2:PCD_Y_W-1] != '0);
  assign clip_low_s6 = rounded_s6[ROUNDED_W-1] && (rounded_s6[ROUNDED_W-2:PCD_Y_W-1] != '1);

  always_comb begin
    if (clip_high_s6) begin
      y_s6 = Y_MAX;
    end else if (clip_low_s6) begin
      y_s6 = Y_MIN;
    end else begin
      y_s6 = rounded_s6[PCD_Y_W-1:0];
    end
  end

  // Register outputs
  // Headers and trailers leave with a zero count and no clip.
  always_ff @(posedge clk) begin
    if (matrix_row_item_valid_s6) begin
      row_matrix_y_s7    <= matrix_row_pixel_valid_s6 ? y_s6 : '0;
      row_matrix_clip_s7 <= matrix_row_pixel_valid_s6 && (clip_high_s6 || clip_low_s6);
    end
  end

endmodule
