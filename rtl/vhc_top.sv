// Vihren-CAL top level

module vhc_top
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Detector stream in
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tuser,
    input  logic              s_axis_tlast,

    // Corrected stream out
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tuser,
    output logic              m_axis_tlast,

    // Registers
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Table port
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [           7:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    output logic irq
);

  logic                       rst_sync_n;

  cfg_t                       ctrl_cfg;

  logic                       ingest_correct_valid;
  beat_t                      ingest_correct_beat;
  logic                       correct_ingest_ready;
  events_t                    ingest_ctrl_events;
  logic        [  VIEW_W-1:0] ingest_ctrl_missing;
  logic                       ingest_ctrl_view_open;
  logic                       ingest_ctrl_empty;

  tbl_rd_req_t                correct_table_req;
  tbl_rd_rsp_t                table_correct_rsp;
  logic                       correct_badchan_valid;
  out_beat_t                  correct_badchan_beat;
  logic                       egress_correct_credit;
  tap_t                       correct_engine_tap;
  events_t                    correct_ctrl_events;

  logic                       badchan_egress_valid;
  out_beat_t                  badchan_egress_beat;
  events_t                    badchan_ctrl_events;

  events_t                    egress_ctrl_events;
  logic                       egress_ctrl_empty;

  logic                       ctrl_table_swap_valid;
  tbl_vec_t                   ctrl_table_swap_tables;
  logic                       ctrl_table_complete_valid;
  tbl_vec_t                   ctrl_table_complete_tables;
  tbl_vec_t                   table_ctrl_active;
  tbl_vec_t                   table_ctrl_valid;
  logic        [MAX_SETS-1:0] table_ctrl_slice_valid;
  tbl_vec_t                   table_ctrl_complete;
  tbl_vec_t                   table_ctrl_pending;
  tbl_vec_t                   table_ctrl_owned;
  tbl_vec_t                   table_ctrl_locked;
  events_t                    table_ctrl_events;
  events_t                    capture_ctrl_events;

  logic                       capture_table_own;
  logic                       capture_table_own_set;
  chan_table_e                capture_table_own_table;
  logic                       capture_table_wr_valid;
  logic        [  CHAN_W-1:0] capture_table_wr_chan;
  logic        [    GAIN_W:0] capture_table_wr_data;
  logic                       capture_table_done;
  logic                       capture_table_prior_valid;
  logic        [  CHAN_W-1:0] capture_table_prior_chan;
  logic                       table_capture_prior_ready;
  logic                       table_capture_prior_rsp_valid;
  logic        [   OFS_W-1:0] table_capture_prior_rsp_offset;

  logic                       tracker_table_rd_valid;
  logic        [  CONV_W-1:0] tracker_table_rd_conv;
  logic                       table_tracker_rd_ready;
  logic                       table_tracker_rd_rsp_valid;
  slice_word_t [NUM_SETS-1:0] table_tracker_rd_rsp_word;
  logic                       tracker_table_wr_valid;
  logic        [  CONV_W-1:0] tracker_table_wr_conv;
  slice_word_t [NUM_SETS-1:0] tracker_table_wr_word;
  logic                       tracker_table_done;
  logic        [NUM_CONV-1:0] table_tracker_mask;
  events_t                    tracker_ctrl_events;

  events_t                    ctrl_events;
  logic                       ctrl_capture_arm;
  logic                       ctrl_capture_abort;
  cap_state_e                 capture_ctrl_state;
  cap_result_e                capture_ctrl_result;
  logic        [FRAMES_W-1:0] capture_ctrl_accepted;
  logic        [FRAMES_W-1:0] capture_ctrl_discarded;
  logic                       tracker_ctrl_walking;
  logic                       tracker_ctrl_swap_pending;

  // Reset deassertion synchronizer
  vhc_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Input framing and checks
  vhc_ingest #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_ingest (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tuser         (s_axis_tuser),
      .s_axis_tlast         (s_axis_tlast),
      .ctrl_ingest_cfg      (ctrl_cfg),
      .ingest_correct_valid (ingest_correct_valid),
      .ingest_correct_beat  (ingest_correct_beat),
      .correct_ingest_ready (correct_ingest_ready),
      .ingest_ctrl_events   (ingest_ctrl_events),
      .ingest_ctrl_missing  (ingest_ctrl_missing),
      .ingest_ctrl_view_open(ingest_ctrl_view_open),
      .ingest_ctrl_empty    (ingest_ctrl_empty)
  );

  // Correction datapath
  vhc_correct #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_correct (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_correct_cfg     (ctrl_cfg),
      .ingest_correct_valid (ingest_correct_valid),
      .ingest_correct_beat  (ingest_correct_beat),
      .correct_ingest_ready (correct_ingest_ready),
      .correct_table_req    (correct_table_req),
      .table_correct_rsp    (table_correct_rsp),
      .correct_egress_valid (correct_badchan_valid),
      .correct_egress_beat  (correct_badchan_beat),
      .egress_correct_credit(egress_correct_credit),
      .correct_engine_tap   (correct_engine_tap),
      .correct_ctrl_events  (correct_ctrl_events)
  );

  // Row buffer and interpolation of bad channels
  vhc_badchan u_badchan (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_badchan_cfg     (ctrl_cfg),
      .correct_badchan_valid(correct_badchan_valid),
      .correct_badchan_beat (correct_badchan_beat),
      .badchan_egress_valid (badchan_egress_valid),
      .badchan_egress_beat  (badchan_egress_beat),
      .badchan_ctrl_events  (badchan_ctrl_events)
  );

  // Output FIFO and stream
  vhc_egress u_egress (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .correct_egress_valid (badchan_egress_valid),
      .correct_egress_beat  (badchan_egress_beat),
      .egress_correct_credit(egress_correct_credit),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tuser         (m_axis_tuser),
      .m_axis_tlast         (m_axis_tlast),
      .egress_ctrl_events   (egress_ctrl_events),
      .egress_ctrl_empty    (egress_ctrl_empty)
  );

  // Tables, banks and the AXI4 table port
  vhc_table_mgr #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_table_mgr (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ctrl_table_cfg                (ctrl_cfg),
      .correct_table_req             (correct_table_req),
      .table_correct_rsp             (table_correct_rsp),
      .s_axi_awid                    (s_axi_awid),
      .s_axi_awaddr                  (s_axi_awaddr),
      .s_axi_awlen                   (s_axi_awlen),
      .s_axi_awsize                  (s_axi_awsize),
      .s_axi_awburst                 (s_axi_awburst),
      .s_axi_awvalid                 (s_axi_awvalid),
      .s_axi_awready                 (s_axi_awready),
      .s_axi_wdata                   (s_axi_wdata),
      .s_axi_wstrb                   (s_axi_wstrb),
      .s_axi_wlast                   (s_axi_wlast),
      .s_axi_wvalid                  (s_axi_wvalid),
      .s_axi_wready                  (s_axi_wready),
      .s_axi_bid                     (s_axi_bid),
      .s_axi_bresp                   (s_axi_bresp),
      .s_axi_bvalid                  (s_axi_bvalid),
      .s_axi_bready                  (s_axi_bready),
      .s_axi_arid                    (s_axi_arid),
      .s_axi_araddr                  (s_axi_araddr),
      .s_axi_arlen                   (s_axi_arlen),
      .s_axi_arsize                  (s_axi_arsize),
      .s_axi_arburst                 (s_axi_arburst),
      .s_axi_arvalid                 (s_axi_arvalid),
      .s_axi_arready                 (s_axi_arready),
      .s_axi_rid                     (s_axi_rid),
      .s_axi_rdata                   (s_axi_rdata),
      .s_axi_rresp                   (s_axi_rresp),
      .s_axi_rlast                   (s_axi_rlast),
      .s_axi_rvalid                  (s_axi_rvalid),
      .s_axi_rready                  (s_axi_rready),
      .ctrl_table_swap_valid         (ctrl_table_swap_valid),
      .ctrl_table_swap_tables        (ctrl_table_swap_tables),
      .ctrl_table_complete_valid     (ctrl_table_complete_valid),
      .ctrl_table_complete_tables    (ctrl_table_complete_tables),
      .table_ctrl_active             (table_ctrl_active),
      .table_ctrl_valid              (table_ctrl_valid),
      .table_ctrl_slice_valid        (table_ctrl_slice_valid),
      .table_ctrl_complete           (table_ctrl_complete),
      .table_ctrl_pending            (table_ctrl_pending),
      .table_ctrl_owned              (table_ctrl_owned),
      .table_ctrl_locked             (table_ctrl_locked),
      .table_ctrl_events             (table_ctrl_events),
      .capture_table_own             (capture_table_own),
      .capture_table_own_set         (capture_table_own_set),
      .capture_table_own_table       (capture_table_own_table),
      .capture_table_wr_valid        (capture_table_wr_valid),
      .capture_table_wr_chan         (capture_table_wr_chan),
      .capture_table_wr_data         (capture_table_wr_data),
      .capture_table_done            (capture_table_done),
      .capture_table_prior_valid     (capture_table_prior_valid),
      .capture_table_prior_chan      (capture_table_prior_chan),
      .table_capture_prior_ready     (table_capture_prior_ready),
      .table_capture_prior_rsp_valid (table_capture_prior_rsp_valid),
      .table_capture_prior_rsp_offset(table_capture_prior_rsp_offset),
      .tracker_table_rd_valid        (tracker_table_rd_valid),
      .tracker_table_rd_conv         (tracker_table_rd_conv),
      .table_tracker_rd_ready        (table_tracker_rd_ready),
      .table_tracker_rd_rsp_valid    (table_tracker_rd_rsp_valid),
      .table_tracker_rd_rsp_word     (table_tracker_rd_rsp_word),
      .tracker_table_wr_valid        (tracker_table_wr_valid),
      .tracker_table_wr_conv         (tracker_table_wr_conv),
      .tracker_table_wr_word         (tracker_table_wr_word),
      .tracker_table_done            (tracker_table_done),
      .table_tracker_mask            (table_tracker_mask)
  );

  // Dark and flat capture engines
  vhc_capture #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_capture (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ctrl_capture_cfg              (ctrl_cfg),
      .ctrl_capture_arm              (ctrl_capture_arm),
      .ctrl_capture_abort            (ctrl_capture_abort),
      .capture_ctrl_state            (capture_ctrl_state),
      .capture_ctrl_result           (capture_ctrl_result),
      .capture_ctrl_accepted         (capture_ctrl_accepted),
      .capture_ctrl_discarded        (capture_ctrl_discarded),
      .capture_ctrl_events           (capture_ctrl_events),
      .ingest_capture_events         (ingest_ctrl_events),
      .correct_capture_tap           (correct_engine_tap),
      .table_capture_pending         (table_ctrl_pending),
      .table_capture_valid           (table_ctrl_valid),
      .capture_table_own             (capture_table_own),
      .capture_table_own_set         (capture_table_own_set),
      .capture_table_own_table       (capture_table_own_table),
      .capture_table_wr_valid        (capture_table_wr_valid),
      .capture_table_wr_chan         (capture_table_wr_chan),
      .capture_table_wr_data         (capture_table_wr_data),
      .capture_table_done            (capture_table_done),
      .capture_table_prior_valid     (capture_table_prior_valid),
      .capture_table_prior_chan      (capture_table_prior_chan),
      .table_capture_prior_ready     (table_capture_prior_ready),
      .table_capture_prior_rsp_valid (table_capture_prior_rsp_valid),
      .table_capture_prior_rsp_offset(table_capture_prior_rsp_offset)
  );

  // Background slice tracker
  vhc_tracker #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_tracker (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ctrl_tracker_cfg          (ctrl_cfg),
      .correct_tracker_tap       (correct_engine_tap),
      .table_tracker_pending     (table_ctrl_pending),
      .capture_tracker_own       (capture_table_own),
      .capture_tracker_own_table (capture_table_own_table),
      .tracker_table_rd_valid    (tracker_table_rd_valid),
      .tracker_table_rd_conv     (tracker_table_rd_conv),
      .table_tracker_rd_ready    (table_tracker_rd_ready),
      .table_tracker_rd_rsp_valid(table_tracker_rd_rsp_valid),
      .table_tracker_rd_rsp_word (table_tracker_rd_rsp_word),
      .tracker_table_wr_valid    (tracker_table_wr_valid),
      .tracker_table_wr_conv     (tracker_table_wr_conv),
      .tracker_table_wr_word     (tracker_table_wr_word),
      .tracker_table_done        (tracker_table_done),
      .table_tracker_mask        (table_tracker_mask),
      .tracker_ctrl_walking      (tracker_ctrl_walking),
      .tracker_ctrl_swap_pending (tracker_ctrl_swap_pending),
      .tracker_ctrl_events       (tracker_ctrl_events)
  );

  // Merge unit events
  assign ctrl_events = ingest_ctrl_events | correct_ctrl_events | egress_ctrl_events |
      table_ctrl_events | capture_ctrl_events | badchan_ctrl_events | tracker_ctrl_events;

  // Registers, counters and interrupt
  vhc_ctrl #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .paddr                     (paddr),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .prdata                    (prdata),
      .pready                    (pready),
      .pslverr                   (pslverr),
      .ctrl_cfg                  (ctrl_cfg),
      .unit_ctrl_events          (ctrl_events),
      .ingest_ctrl_missing       (ingest_ctrl_missing),
      .ingest_ctrl_view_open     (ingest_ctrl_view_open),
      .ingest_ctrl_empty         (ingest_ctrl_empty),
      .egress_ctrl_empty         (egress_ctrl_empty),
      .ctrl_table_swap_valid     (ctrl_table_swap_valid),
      .ctrl_table_swap_tables    (ctrl_table_swap_tables),
      .ctrl_table_complete_valid (ctrl_table_complete_valid),
      .ctrl_table_complete_tables(ctrl_table_complete_tables),
      .table_ctrl_active         (table_ctrl_active),
      .table_ctrl_valid          (table_ctrl_valid),
      .table_ctrl_slice_valid    (table_ctrl_slice_valid),
      .table_ctrl_complete       (table_ctrl_complete),
      .table_ctrl_pending        (table_ctrl_pending),
      .table_ctrl_owned          (table_ctrl_owned),
      .table_ctrl_locked         (table_ctrl_locked),
      .ctrl_capture_arm          (ctrl_capture_arm),
      .ctrl_capture_abort        (ctrl_capture_abort),
      .capture_ctrl_state        (capture_ctrl_state),
      .capture_ctrl_result       (capture_ctrl_result),
      .capture_ctrl_accepted     (capture_ctrl_accepted),
      .capture_ctrl_discarded    (capture_ctrl_discarded),
      .tracker_ctrl_walking      (tracker_ctrl_walking),
      .tracker_ctrl_swap_pending (tracker_ctrl_swap_pending),
      .irq                       (irq)
  );

endmodule
