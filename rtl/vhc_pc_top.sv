// Projection compressor

module vhc_pc_top
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256,
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [PC_IN_W-1:0] s_axis_tdata,
    input  logic               s_axis_tuser,
    input  logic               s_axis_tlast,

    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [PC_OUT_W-1:0] m_axis_tdata,
    output logic                m_axis_tuser,
    output logic                m_axis_tlast,

    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [PC_APB_ADDR_W-1:0] paddr,
    input  logic [PC_APB_DATA_W-1:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [PC_APB_DATA_W-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,

    output logic irq
);

  logic                                    rst_sync_n;

  // Settings and status
  logic                                    ctrl_frame_enable;
  logic                                    ctrl_frame_force_raw;
  logic           [      PC_ROW_LEN_W-1:0] ctrl_frame_row_len;
  logic                                    frame_ctrl_view_open;
  logic                                    frame_ctrl_dropping;
  logic                                    frame_ctrl_idle;
  logic                                    egress_ctrl_empty;

  // Events
  logic                                    frame_ctrl_event_view_in;
  logic                                    frame_ctrl_event_view_dropped;
  logic                                    frame_ctrl_event_no_trailer;
  logic                                    frame_ctrl_event_long;
  logic                                    frame_ctrl_event_orphan;
  logic                                    frame_ctrl_event_sample_in;
  logic                                    code_ctrl_event_escape;
  logic                                    code_ctrl_event_block_zero;
  logic                                    code_ctrl_event_block_raw;
  logic                                    code_ctrl_event_block_rice;
  logic                                    egress_ctrl_event_word_out;
  logic                                    egress_ctrl_event_packet_out;
  logic           [     PC_NUM_EVENTS-1:0] unit_ctrl_events;

  // Datapath
  logic                                    frame_predict_valid;
  pc_frame_item_t                          frame_predict_item;
  logic                                    predict_select_valid;
  pc_resid_item_t                          predict_select_item;
  logic                                    select_code_valid;
  pc_sel_item_t                            select_code_item;
  logic                                    code_pack_valid;
  pc_code_item_t                           code_pack_item;
  logic           [   PC_WORD_COUNT_W-1:0] pack_egress_word_count;
  pc_out_word_t   [PC_WORDS_PER_CYCLE-1:0] pack_egress_words;
  logic           [   PC_WORD_COUNT_W-1:0] pack_egress_release;
  logic           [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return;

  // Synchronize reset release
  vhc_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Input framing and reservations
  vhc_pc_frame #(
      .MAX_ROW_LEN(MAX_ROW_LEN)
  ) u_frame (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tuser                 (s_axis_tuser),
      .s_axis_tlast                 (s_axis_tlast),
      .ctrl_frame_enable            (ctrl_frame_enable),
      .ctrl_frame_force_raw         (ctrl_frame_force_raw),
      .ctrl_frame_row_len           (ctrl_frame_row_len),
      .egress_frame_credit_return   (egress_frame_credit_return),
      .frame_predict_valid          (frame_predict_valid),
      .frame_predict_item           (frame_predict_item),
      .frame_ctrl_view_open         (frame_ctrl_view_open),
      .frame_ctrl_dropping          (frame_ctrl_dropping),
      .frame_ctrl_idle              (frame_ctrl_idle),
      .frame_ctrl_event_view_in     (frame_ctrl_event_view_in),
      .frame_ctrl_event_view_dropped(frame_ctrl_event_view_dropped),
      .frame_ctrl_event_no_trailer  (frame_ctrl_event_no_trailer),
      .frame_ctrl_event_long        (frame_ctrl_event_long),
      .frame_ctrl_event_orphan      (frame_ctrl_event_orphan),
      .frame_ctrl_event_sample_in   (frame_ctrl_event_sample_in)
  );

  // Prediction and residual mapping
  vhc_pc_predict #(
      .MAX_ROW_LEN(MAX_ROW_LEN)
  ) u_predict (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .frame_predict_valid (frame_predict_valid),
      .frame_predict_item  (frame_predict_item),
      .predict_select_valid(predict_select_valid),
      .predict_select_item (predict_select_item)
  );

  // Option choice per block
  vhc_pc_select u_select (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .predict_select_valid(predict_select_valid),
      .predict_select_item (predict_select_item),
      .select_code_valid   (select_code_valid),
      .select_code_item    (select_code_item)
  );

  // Codewords
  vhc_pc_code u_code (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .select_code_valid         (select_code_valid),
      .select_code_item          (select_code_item),
      .code_pack_valid           (code_pack_valid),
      .code_pack_item            (code_pack_item),
      .code_ctrl_event_escape    (code_ctrl_event_escape),
      .code_ctrl_event_block_zero(code_ctrl_event_block_zero),
      .code_ctrl_event_block_raw (code_ctrl_event_block_raw),
      .code_ctrl_event_block_rice(code_ctrl_event_block_rice)
  );

  // Packet words and CRC
  vhc_pc_pack u_pack (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .code_pack_valid       (code_pack_valid),
      .code_pack_item        (code_pack_item),
      .pack_egress_word_count(pack_egress_word_count),
      .pack_egress_words     (pack_egress_words),
      .pack_egress_release   (pack_egress_release)
  );

  // Output FIFO and stream
  vhc_pc_egress u_egress (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .pack_egress_word_count      (pack_egress_word_count),
      .pack_egress_words           (pack_egress_words),
      .pack_egress_release         (pack_egress_release),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tuser                (m_axis_tuser),
      .m_axis_tlast                (m_axis_tlast),
      .egress_frame_credit_return  (egress_frame_credit_return),
      .egress_ctrl_empty           (egress_ctrl_empty),
      .egress_ctrl_event_word_out  (egress_ctrl_event_word_out),
      .egress_ctrl_event_packet_out(egress_ctrl_event_packet_out)
  );

  // Gather events by index
  always_comb begin
    unit_ctrl_events = '0;
    unit_ctrl_events[PC_EV_VIEW_IN] = frame_ctrl_event_view_in;
    unit_ctrl_events[PC_EV_PACKET_OUT] = egress_ctrl_event_packet_out;
    unit_ctrl_events[PC_EV_VIEW_DROPPED] = frame_ctrl_event_view_dropped;
    unit_ctrl_events[PC_EV_NO_TRAILER] = frame_ctrl_event_no_trailer;
    unit_ctrl_events[PC_EV_LONG] = frame_ctrl_event_long;
    unit_ctrl_events[PC_EV_ORPHAN] = frame_ctrl_event_orphan;
    unit_ctrl_events[PC_EV_SAMPLE_IN] = frame_ctrl_event_sample_in;
    unit_ctrl_events[PC_EV_WORD_OUT] = egress_ctrl_event_word_out;
    unit_ctrl_events[PC_EV_ESCAPE] = code_ctrl_event_escape;
    unit_ctrl_events[PC_EV_BLOCK_ZERO] = code_ctrl_event_block_zero;
    unit_ctrl_events[PC_EV_BLOCK_RAW] = code_ctrl_event_block_raw;
    unit_ctrl_events[PC_EV_BLOCK_RICE] = code_ctrl_event_block_rice;
  end

  // Registers, counters and interrupt
  vhc_pc_ctrl #(
      .MAX_ROW_LEN(MAX_ROW_LEN),
      .COUNT_W    (COUNT_W)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .ctrl_frame_enable   (ctrl_frame_enable),
      .ctrl_frame_force_raw(ctrl_frame_force_raw),
      .ctrl_frame_row_len  (ctrl_frame_row_len),
      .frame_ctrl_view_open(frame_ctrl_view_open),
      .frame_ctrl_dropping (frame_ctrl_dropping),
      .frame_ctrl_idle     (frame_ctrl_idle),
      .egress_ctrl_empty   (egress_ctrl_empty),
      .unit_ctrl_events    (unit_ctrl_events)
  );

endmodule
