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

  // Fields that pass the arithmetic unchanged
  typedef struct packed {
    pcd_context_t           view;
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    logic [PCD_IN_W-1:0]    data;
  } pass_t;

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

  // Stage s7: rows' results
  pcd_y_t row_matrix_y_s7;
  logic [PCD_THRESHOLDS-1:0] row_matrix_clip_s7;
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

  // Compute one row of M C' - K S per threshold
  for (genvar b = 0; b < PCD_THRESHOLDS; b++) begin : g_row
    vhc_pcd_matrix_row u_row (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .matrix_row_pixel_valid_s1(pixel_valid_pipe[OPERAND_STAGE]),
        .matrix_row_m_s1          (coefs_s1.m[b]),
        .matrix_row_k_s1          (coefs_s1.k[b]),
        .matrix_row_cp_s1         (cp_s1),
        .matrix_row_sum_s1        (sum_s1),
        .matrix_row_pixel_valid_s4(pixel_valid_pipe[PRODUCT_STAGE+1]),
        .matrix_row_pixel_valid_s5(pixel_valid_pipe[PRODUCT_STAGE+2]),
        .matrix_row_item_valid_s6 (item_valid_pipe[LATENCY-1]),
        .matrix_row_pixel_valid_s6(pixel_valid_pipe[LATENCY-1]),
        .row_matrix_y_s7          (row_matrix_y_s7[b]),
        .row_matrix_clip_s7       (row_matrix_clip_s7[b])
    );
  end

  // Merge row clips
  assign clipped_s7 = row_matrix_clip_s7 != '0;

  assign matrix_egress_valid = item_valid_pipe[LATENCY];

  always_comb begin
    matrix_egress_item = '0;
    matrix_egress_item.view = pass_pipe[LATENCY].view;
    matrix_egress_item.flags = pass_pipe[LATENCY].flags;
    matrix_egress_item.flags[PCD_FLAG_CLIPPED] = clipped_s7;
    matrix_egress_item.raw_count = pass_pipe[LATENCY].raw_count;
    matrix_egress_item.y = row_matrix_y_s7;
    matrix_egress_item.data = pass_pipe[LATENCY].data;
  end

  assign matrix_ctrl_event_clipped = item_valid_pipe[LATENCY] && clipped_s7;

endmodule
