// Two-stage multiplier

module vhc_mul2 #(
    parameter  int unsigned A_W      = 24,
    parameter  int unsigned B_W      = 24,
    parameter  bit          A_SIGNED = 1'b0,
    parameter  int unsigned PARTS    = 2,
    localparam int unsigned P_W      = A_W + B_W
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic           out_valid,
    output logic [P_W-1:0] product
);

  localparam int unsigned PART_W = (B_W + PARTS - 1) / PARTS;
  localparam int unsigned B_PAD_W = PART_W * PARTS;
  localparam int unsigned PARTIAL_W = A_W + PART_W + 1;

  logic signed [        A_W:0] a_ext;
  logic        [  B_PAD_W-1:0] b_pad;
  logic signed [PARTIAL_W-1:0] partial_s1[PARTS];
  logic signed [      P_W-1:0] sum_s1;
  logic                        valid_s1;

  if (PARTS < 1 || PARTS > B_W) begin : g_parts_check
    $error("vhc_mul2: PARTS must be 1 to B_W");
  end

  // Extend operands
  assign a_ext = $signed({A_SIGNED ? a[A_W-1] : 1'b0, a});
  if (B_PAD_W > B_W) begin : g_pad
    assign b_pad = {{(B_PAD_W - B_W) {1'b0}}, b};
  end else begin : g_no_pad
    assign b_pad = b;
  end

  // Form one partial product per slice of b
  for (genvar part = 0; part < PARTS; part++) begin : g_partial
    logic signed [PART_W:0] b_part;

    assign b_part = $signed({1'b0, b_pad[part*PART_W+:PART_W]});

    always_ff @(posedge clk) begin
      if (in_valid) begin
        partial_s1[part] <= PARTIAL_W'(a_ext * b_part);
      end
    end
  end

  // Add shifted partial products
  always_comb begin
    sum_s1 = '0;
    for (int part = 0; part < PARTS; part++) begin
      sum_s1 = sum_s1 + (P_W'(partial_s1[part]) <<< (part * PART_W));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product <= sum_s1;
    end
  end

  // Track valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

endmodule
