// Photon-counting ingest credit proof

module pcd_ingest_credit_fv
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free input stream and settings, including closing headers and orphans
    input logic                        s_axis_tvalid,
    input logic [        PCD_IN_W-1:0] s_axis_tdata,
    input logic                        s_axis_tuser,
    input logic                        s_axis_tlast,
    input logic                        enable,
    input logic [      PCD_GEOM_W-1:0] row_len,
    input logic [      PCD_GEOM_W-1:0] num_rows,
    input logic [PCD_RATE_SCALE_W-1:0] rate_scale,
    input logic                        set,
    input logic                        set_valid,

    // Free credit returns from the stencil, one per item sent earlier
    input logic stencil_credit
);

  localparam int unsigned MAX_ROW_LEN = 8;
  localparam int unsigned MAX_PIXELS = 16;
  localparam int unsigned CREDIT_W = $clog2(PCD_STENCIL_FIFO_DEPTH + 1);
  localparam int unsigned SUM_W = CREDIT_W + 1;
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(PCD_STENCIL_FIFO_DEPTH);

  logic                        s_axis_tready;
  logic                        item_valid;
  pcd_in_item_t                item;

  logic                        reset_done = 1'b0;
  logic         [CREDIT_W-1:0] outstanding;

  vhc_pcd_ingest #(
      .MAX_ROW_LEN(MAX_ROW_LEN),
      .MAX_PIXELS (MAX_PIXELS)
  ) u_ingest (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .s_axis_tvalid                 (s_axis_tvalid),
      .s_axis_tready                 (s_axis_tready),
      .s_axis_tdata                  (s_axis_tdata),
      .s_axis_tuser                  (s_axis_tuser),
      .s_axis_tlast                  (s_axis_tlast),
      .ctrl_ingest_enable            (enable),
      .ctrl_ingest_row_len           (row_len),
      .ctrl_ingest_num_rows          (num_rows),
      .ctrl_ingest_rate_scale        (rate_scale),
      .table_ingest_set              (set),
      .table_ingest_set_valid        (set_valid),
      .ingest_table_header           (),
      .stencil_ingest_credit         (stencil_credit),
      .ingest_pileup_valid           (item_valid),
      .ingest_pileup_item            (item),
      .ingest_ctrl_view_open         (),
      .ingest_ctrl_idle              (),
      .ingest_ctrl_event_view_in     (),
      .ingest_ctrl_event_view_dropped(),
      .ingest_ctrl_event_crc_error   (),
      .ingest_ctrl_event_gap         (),
      .ingest_ctrl_event_short       (),
      .ingest_ctrl_event_long        (),
      .ingest_ctrl_event_unterminated(),
      .ingest_ctrl_event_orphan      (),
      .ingest_ctrl_event_pixel_in    ()
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  // Settings keep to the register checks
  always_comb begin
    assume (reset_done || !rst_n);
    assume (row_len >= PCD_GEOM_W'(PCD_ROW_LEN_MIN));
    assume (row_len <= PCD_GEOM_W'(MAX_ROW_LEN));
    assume (num_rows >= PCD_GEOM_W'(PCD_NUM_ROWS_MIN));
    assume (32'(row_len) * 32'(num_rows) <= MAX_PIXELS);
  end

  // Let the stencil return one credit for each item sent earlier
  always_comb begin
    assume (!stencil_credit || (outstanding != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(item_valid) - CREDIT_W'(stencil_credit);
    end
  end

  // Ingest never sends an item without credit, and its counter never passes the FIFO's depth
  always_comb begin
    if (rst_n) begin
      assert (u_ingest.credits <= CREDITS_FULL);
      assert (!u_ingest.item_valid_s1 || (u_ingest.credits != '0));
      assert (SUM_W'(u_ingest.credits) + SUM_W'(outstanding) + SUM_W'(item_valid)
          == SUM_W'(PCD_STENCIL_FIFO_DEPTH));
    end
  end

endmodule
