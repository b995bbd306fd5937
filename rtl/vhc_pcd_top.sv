// Photon-counting correction engine

module vhc_pcd_top
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned MAX_PIXELS  = 16384,
    parameter int unsigned COUNT_W     = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [PCD_IN_W-1:0] s_axis_tdata,
    input  logic                s_axis_tuser,
    input  logic                s_axis_tlast,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [PCD_OUT_W-1:0] m_axis_tdata,
    output logic                 m_axis_tuser,
    output logic                 m_axis_tlast,

    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [PCD_APB_ADDR_W-1:0] paddr,
    input  logic [PCD_APB_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [PCD_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    output logic irq
);

  logic                                            rst_sync_n;

  // Settings and status
  logic                                            ctrl_ingest_enable;
  logic               [      PCD_GEOM_W-1:0]       ctrl_ingest_row_len;
  logic               [      PCD_GEOM_W-1:0]       ctrl_ingest_num_rows;
  logic               [PCD_RATE_SCALE_W-1:0]       ctrl_ingest_rate_scale;
  logic                                            ingest_ctrl_view_open;
  logic                                            ingest_ctrl_idle;
  logic                                            table_ctrl_swap_pending;
  logic                                            table_ctrl_shadow_busy;
  logic                                            table_ctrl_active_valid;
  logic                                            table_ctrl_shadow_valid;
  logic                                            table_ctrl_active_set;
  logic                                            table_ctrl_empty;
  logic                                            egress_ctrl_empty;

  // Table port
  logic                                            ctrl_table_request_valid;
  pcd_table_request_t                              ctrl_table_request;
  logic                                            table_ctrl_response_valid;
  logic               [  PCD_APB_DATA_W-1:0]       table_ctrl_rdata;
  logic                                            table_ctrl_error;

  // Events
  logic                                            ingest_ctrl_event_view_in;
  logic                                            ingest_ctrl_event_view_dropped;
  logic                                            ingest_ctrl_event_crc_error;
  logic                                            ingest_ctrl_event_gap;
  logic                                            ingest_ctrl_event_short;
  logic                                            ingest_ctrl_event_long;
  logic                                            ingest_ctrl_event_unterminated;
  logic                                            ingest_ctrl_event_orphan;
  logic                                            ingest_ctrl_event_pixel_in;
  logic                                            repair_ctrl_event_bad;
  logic                                            repair_ctrl_event_saturated;
  logic                                            repair_ctrl_event_order;
  logic                                            repair_ctrl_event_range;
  logic                                            repair_ctrl_event_unrecovered;
  logic                                            matrix_ctrl_event_clipped;
  logic                                            egress_ctrl_event_view_out;
  logic                                            table_ctrl_event_swap;
  logic               [  PCD_EV_REFUSED-1:0]       unit_ctrl_events;

  // Table sets at the header
  logic                                            ingest_table_header;
  logic                                            table_ingest_set;
  logic                                            table_ingest_set_valid;

  // Table reads
  logic                                            pileup_table_pixel_read;
  logic                                            pileup_table_pixel_set;
  logic               [      PCD_GEOM_W-1:0]       pileup_table_pixel_index;
  pcd_pixel_entry_t                                table_pileup_pixel_entry;
  logic                                            pileup_table_curve_read;
  logic                                            pileup_table_curve_set;
  logic               [   PCD_SEGMENT_W-1:0]       pileup_table_curve_segment;
  pcd_curve_word_t                                 table_pileup_curve_word;
  pcd_coef_set_t      [        PCD_SETS-1:0]       table_matrix_coefs;
  logic               [        PCD_SETS-1:0][31:0] table_egress_table_id;

  // Datapath
  logic                                            ingest_pileup_valid;
  pcd_in_item_t                                    ingest_pileup_item;
  logic                                            pileup_repair_valid;
  pcd_cp_item_t                                    pileup_repair_item;
  logic                                            repair_stencil_valid;
  pcd_cp_item_t                                    repair_stencil_item;
  logic                                            stencil_matrix_valid;
  pcd_stencil_item_t                               stencil_matrix_item;
  logic                                            matrix_egress_valid;
  pcd_out_item_t                                   matrix_egress_item;

  // Credits
  logic                                            stencil_ingest_credit;
  logic                                            egress_stencil_credit;

  // Synchronize reset release
  vhc_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Input framing, checks and credit A
  vhc_pcd_ingest #(
      .MAX_ROW_LEN(MAX_ROW_LEN),
      .MAX_PIXELS (MAX_PIXELS)
  ) u_ingest (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .s_axis_tvalid                 (s_axis_tvalid),
      .s_axis_tready                 (s_axis_tready),
      .s_axis_tdata                  (s_axis_tdata),
      .s_axis_tuser                  (s_axis_tuser),
      .s_axis_tlast                  (s_axis_tlast),
      .ctrl_ingest_enable            (ctrl_ingest_enable),
      .ctrl_ingest_row_len           (ctrl_ingest_row_len),
      .ctrl_ingest_num_rows          (ctrl_ingest_num_rows),
      .ctrl_ingest_rate_scale        (ctrl_ingest_rate_scale),
      .table_ingest_set              (table_ingest_set),
      .table_ingest_set_valid        (table_ingest_set_valid),
      .ingest_table_header           (ingest_table_header),
      .stencil_ingest_credit         (stencil_ingest_credit),
      .ingest_pileup_valid           (ingest_pileup_valid),
      .ingest_pileup_item            (ingest_pileup_item),
      .ingest_ctrl_view_open         (ingest_ctrl_view_open),
      .ingest_ctrl_idle              (ingest_ctrl_idle),
      .ingest_ctrl_event_view_in     (ingest_ctrl_event_view_in),
      .ingest_ctrl_event_view_dropped(ingest_ctrl_event_view_dropped),
      .ingest_ctrl_event_crc_error   (ingest_ctrl_event_crc_error),
      .ingest_ctrl_event_gap         (ingest_ctrl_event_gap),
      .ingest_ctrl_event_short       (ingest_ctrl_event_short),
      .ingest_ctrl_event_long        (ingest_ctrl_event_long),
      .ingest_ctrl_event_unterminated(ingest_ctrl_event_unterminated),
      .ingest_ctrl_event_orphan      (ingest_ctrl_event_orphan),
      .ingest_ctrl_event_pixel_in    (ingest_ctrl_event_pixel_in)
  );

  // Rate index, curves and C times k
  vhc_pcd_pileup u_pileup (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ingest_pileup_valid       (ingest_pileup_valid),
      .ingest_pileup_item        (ingest_pileup_item),
      .pileup_table_pixel_read   (pileup_table_pixel_read),
      .pileup_table_pixel_set    (pileup_table_pixel_set),
      .pileup_table_pixel_index  (pileup_table_pixel_index),
      .table_pileup_pixel_entry  (table_pileup_pixel_entry),
      .pileup_table_curve_read   (pileup_table_curve_read),
      .pileup_table_curve_set    (pileup_table_curve_set),
      .pileup_table_curve_segment(pileup_table_curve_segment),
      .table_pileup_curve_word   (table_pileup_curve_word),
      .pileup_repair_valid       (pileup_repair_valid),
      .pileup_repair_item        (pileup_repair_item)
  );

  // Invalid pixels from their row neighbours
  vhc_pcd_repair u_repair (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .pileup_repair_valid          (pileup_repair_valid),
      .pileup_repair_item           (pileup_repair_item),
      .repair_stencil_valid         (repair_stencil_valid),
      .repair_stencil_item          (repair_stencil_item),
      .repair_ctrl_event_bad        (repair_ctrl_event_bad),
      .repair_ctrl_event_saturated  (repair_ctrl_event_saturated),
      .repair_ctrl_event_order      (repair_ctrl_event_order),
      .repair_ctrl_event_range      (repair_ctrl_event_range),
      .repair_ctrl_event_unrecovered(repair_ctrl_event_unrecovered)
  );

  // Row slots, neighbour sums and credit B
  vhc_pcd_stencil #(
      .MAX_ROW_LEN(MAX_ROW_LEN)
  ) u_stencil (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .repair_stencil_valid (repair_stencil_valid),
      .repair_stencil_item  (repair_stencil_item),
      .stencil_ingest_credit(stencil_ingest_credit),
      .stencil_matrix_valid (stencil_matrix_valid),
      .stencil_matrix_item  (stencil_matrix_item),
      .egress_stencil_credit(egress_stencil_credit)
  );

  // Charge-sharing matrix
  vhc_pcd_matrix u_matrix (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .stencil_matrix_valid     (stencil_matrix_valid),
      .stencil_matrix_item      (stencil_matrix_item),
      .table_matrix_coefs       (table_matrix_coefs),
      .matrix_egress_valid      (matrix_egress_valid),
      .matrix_egress_item       (matrix_egress_item),
      .matrix_ctrl_event_clipped(matrix_ctrl_event_clipped)
  );

  // Output FIFO and stream
  vhc_pcd_egress u_egress (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .matrix_egress_valid       (matrix_egress_valid),
      .matrix_egress_item        (matrix_egress_item),
      .table_egress_table_id     (table_egress_table_id),
      .m_axis_tvalid             (m_axis_tvalid),
      .m_axis_tready             (m_axis_tready),
      .m_axis_tdata              (m_axis_tdata),
      .m_axis_tuser              (m_axis_tuser),
      .m_axis_tlast              (m_axis_tlast),
      .egress_stencil_credit     (egress_stencil_credit),
      .egress_ctrl_empty         (egress_ctrl_empty),
      .egress_ctrl_event_view_out(egress_ctrl_event_view_out)
  );

  // Table banks, coefficient sets and swaps
  vhc_pcd_table #(
      .MAX_PIXELS(MAX_PIXELS)
  ) u_table (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ingest_table_header       (ingest_table_header),
      .table_ingest_set          (table_ingest_set),
      .table_ingest_set_valid    (table_ingest_set_valid),
      .ingest_table_item_valid   (ingest_pileup_valid),
      .ingest_table_item_set     (ingest_pileup_item.view.set),
      .matrix_table_item_valid   (matrix_egress_valid),
      .matrix_table_item_set     (matrix_egress_item.view.set),
      .pileup_table_pixel_read   (pileup_table_pixel_read),
      .pileup_table_pixel_set    (pileup_table_pixel_set),
      .pileup_table_pixel_index  (pileup_table_pixel_index),
      .table_pileup_pixel_entry  (table_pileup_pixel_entry),
      .pileup_table_curve_read   (pileup_table_curve_read),
      .pileup_table_curve_set    (pileup_table_curve_set),
      .pileup_table_curve_segment(pileup_table_curve_segment),
      .table_pileup_curve_word   (table_pileup_curve_word),
      .table_matrix_coefs        (table_matrix_coefs),
      .table_egress_table_id     (table_egress_table_id),
      .ctrl_table_request_valid  (ctrl_table_request_valid),
      .ctrl_table_request        (ctrl_table_request),
      .table_ctrl_response_valid (table_ctrl_response_valid),
      .table_ctrl_rdata          (table_ctrl_rdata),
      .table_ctrl_error          (table_ctrl_error),
      .table_ctrl_swap_pending   (table_ctrl_swap_pending),
      .table_ctrl_shadow_busy    (table_ctrl_shadow_busy),
      .table_ctrl_active_valid   (table_ctrl_active_valid),
      .table_ctrl_shadow_valid   (table_ctrl_shadow_valid),
      .table_ctrl_active_set     (table_ctrl_active_set),
      .table_ctrl_empty          (table_ctrl_empty),
      .table_ctrl_event_swap     (table_ctrl_event_swap)
  );

  // Gather events by index
  always_comb begin
    unit_ctrl_events = '0;
    unit_ctrl_events[PCD_EV_VIEW_IN] = ingest_ctrl_event_view_in;
    unit_ctrl_events[PCD_EV_VIEW_OUT] = egress_ctrl_event_view_out;
    unit_ctrl_events[PCD_EV_VIEW_DROPPED] = ingest_ctrl_event_view_dropped;
    unit_ctrl_events[PCD_EV_CRC_ERROR] = ingest_ctrl_event_crc_error;
    unit_ctrl_events[PCD_EV_GAP] = ingest_ctrl_event_gap;
    unit_ctrl_events[PCD_EV_SHORT] = ingest_ctrl_event_short;
    unit_ctrl_events[PCD_EV_LONG] = ingest_ctrl_event_long;
    unit_ctrl_events[PCD_EV_UNTERMINATED] = ingest_ctrl_event_unterminated;
    unit_ctrl_events[PCD_EV_ORPHAN] = ingest_ctrl_event_orphan;
    unit_ctrl_events[PCD_EV_PIXEL_IN] = ingest_ctrl_event_pixel_in;
    unit_ctrl_events[PCD_EV_BAD] = repair_ctrl_event_bad;
    unit_ctrl_events[PCD_EV_SATURATED] = repair_ctrl_event_saturated;
    unit_ctrl_events[PCD_EV_ORDER] = repair_ctrl_event_order;
    unit_ctrl_events[PCD_EV_RANGE] = repair_ctrl_event_range;
    unit_ctrl_events[PCD_EV_UNRECOVERED] = repair_ctrl_event_unrecovered;
    unit_ctrl_events[PCD_EV_CLIPPED] = matrix_ctrl_event_clipped;
    unit_ctrl_events[PCD_EV_SWAP] = table_ctrl_event_swap;
  end

  // Registers, counters and interrupt
  vhc_pcd_ctrl #(
      .MAX_ROW_LEN(MAX_ROW_LEN),
      .MAX_PIXELS (MAX_PIXELS),
      .COUNT_W    (COUNT_W)
  ) u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .pstrb                    (pstrb),
      .pprot                    (pprot),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .irq                      (irq),
      .ctrl_ingest_enable       (ctrl_ingest_enable),
      .ctrl_ingest_row_len      (ctrl_ingest_row_len),
      .ctrl_ingest_num_rows     (ctrl_ingest_num_rows),
      .ctrl_ingest_rate_scale   (ctrl_ingest_rate_scale),
      .ctrl_table_request_valid (ctrl_table_request_valid),
      .ctrl_table_request       (ctrl_table_request),
      .table_ctrl_response_valid(table_ctrl_response_valid),
      .table_ctrl_rdata         (table_ctrl_rdata),
      .table_ctrl_error         (table_ctrl_error),
      .ingest_ctrl_view_open    (ingest_ctrl_view_open),
      .ingest_ctrl_idle         (ingest_ctrl_idle),
      .table_ctrl_swap_pending  (table_ctrl_swap_pending),
      .table_ctrl_shadow_busy   (table_ctrl_shadow_busy),
      .table_ctrl_active_valid  (table_ctrl_active_valid),
      .table_ctrl_shadow_valid  (table_ctrl_shadow_valid),
      .table_ctrl_active_set    (table_ctrl_active_set),
      .table_ctrl_empty         (table_ctrl_empty),
      .egress_ctrl_empty        (egress_ctrl_empty),
      .unit_ctrl_events         (unit_ctrl_events)
  );

endmodule
