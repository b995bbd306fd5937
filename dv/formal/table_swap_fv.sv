// Swap timing and refusal proof

module table_swap_fv
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers, commands and views seen by the capture control
    input cfg_t    cfg,
    input logic    capture_arm,
    input logic    capture_abort,
    input events_t ingest_events,
    input tap_t    capture_tap,
    input logic    dark_leak,
    input logic    dark_pass_done,
    input logic    flat_pass_done,
    input logic    accum_busy,

    // Free inputs of the table manager
    input tbl_rd_req_t                  correct_table_req,
    input logic        [  AXI_ID_W-1:0] s_axi_awid,
    input logic        [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic        [           7:0] s_axi_awlen,
    input logic        [           2:0] s_axi_awsize,
    input logic        [           1:0] s_axi_awburst,
    input logic                         s_axi_awvalid,
    input logic        [AXI_DATA_W-1:0] s_axi_wdata,
    input logic        [           7:0] s_axi_wstrb,
    input logic                         s_axi_wlast,
    input logic                         s_axi_wvalid,
    input logic                         s_axi_bready,
    input logic        [  AXI_ID_W-1:0] s_axi_arid,
    input logic        [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic        [           7:0] s_axi_arlen,
    input logic        [           2:0] s_axi_arsize,
    input logic        [           1:0] s_axi_arburst,
    input logic                         s_axi_arvalid,
    input logic                         s_axi_rready,
    input logic                         swap_valid,
    input tbl_vec_t                     swap_tables,
    input logic                         complete_valid,
    input tbl_vec_t                     complete_tables,
    input logic                         capture_wr_valid,
    input logic        [    CHAN_W-1:0] capture_wr_chan,
    input logic        [      GAIN_W:0] capture_wr_data,
    input logic                         capture_prior_valid,
    input logic        [    CHAN_W-1:0] capture_prior_chan,
    input logic                         tracker_rd_valid,
    input logic        [    CONV_W-1:0] tracker_rd_conv,
    input logic                         tracker_wr_valid,
    input logic        [    CONV_W-1:0] tracker_wr_conv,
    input slice_word_t [           1:0] tracker_wr_word,
    input logic                         tracker_done
);

  localparam int unsigned NUM_SETS = 2;
  localparam int unsigned NUM_CONV = 2;
  localparam tbl_vec_t TABLES_PRESENT = 5'b11111;
  localparam tbl_vec_t SLICE_BIT = tbl_vec_t'(1 << TBL_BIT_SLICE);

  tbl_vec_t    pending;
  tbl_vec_t    valid;
  logic        own;
  logic        own_set;
  chan_table_e own_table;
  logic        table_done;
  cap_state_e  state;

  tbl_vec_t    active;
  events_t     events;
  tbl_rd_req_t request_s1;
  logic        view_open;
  logic        window;
  logic        window_before;
  tbl_vec_t    active_before;
  tbl_vec_t    pending_before;
  tbl_vec_t    view_banks;
  tbl_vec_t    capture_locks;
  tbl_vec_t    refused;
  tbl_vec_t    requested;
  tbl_vec_t    requested_before;
  tbl_vec_t    refused_before;
  tbl_vec_t    tracker_swap_before;
  logic        complete_refused;
  logic        command_refused_before;
  logic        capturing;
  logic        armed_set;
  logic        armed_flat;
  tbl_vec_t    capture_owns;
  tbl_vec_t    tracker_owns;
  logic        started;

  vhc_capture_ctrl #(
      .NUM_SETS(NUM_SETS)
  ) u_capture (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_capture_cfg       (cfg),
      .ctrl_capture_arm       (capture_arm),
      .ctrl_capture_abort     (capture_abort),
      .table_capture_pending  (pending),
      .table_capture_valid    (valid),
      .ingest_capture_events  (ingest_events),
      .correct_capture_tap    (capture_tap),
      .capture_engine_cfg     (),
      .capture_dark_frame     (),
      .capture_flat_frame     (),
      .dark_capture_leak      (dark_leak),
      .capture_dark_pass_start(),
      .capture_flat_pass_start(),
      .dark_capture_pass_done (dark_pass_done),
      .flat_capture_pass_done (flat_pass_done),
      .capture_accum_first    (),
      .capture_accum_minimum  (),
      .capture_accum_end_valid(),
      .capture_accum_commit   (),
      .accum_capture_busy     (accum_busy),
      .capture_table_own      (own),
      .capture_table_own_set  (own_set),
      .capture_table_own_table(own_table),
      .capture_table_done     (table_done),
      .capture_ctrl_state     (state),
      .capture_ctrl_result    (),
      .capture_ctrl_accepted  (),
      .capture_ctrl_discarded (),
      .capture_events         ()
  );

  vhc_table_mgr #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ctrl_table_cfg                (cfg),
      .correct_table_req             (correct_table_req),
      .table_correct_rsp             (),
      .s_axi_awid                    (s_axi_awid),
      .s_axi_awaddr                  (s_axi_awaddr),
      .s_axi_awlen                   (s_axi_awlen),
      .s_axi_awsize                  (s_axi_awsize),
      .s_axi_awburst                 (s_axi_awburst),
      .s_axi_awvalid                 (s_axi_awvalid),
      .s_axi_awready                 (),
      .s_axi_wdata                   (s_axi_wdata),
      .s_axi_wstrb                   (s_axi_wstrb),
      .s_axi_wlast                   (s_axi_wlast),
      .s_axi_wvalid                  (s_axi_wvalid),
      .s_axi_wready                  (),
      .s_axi_bid                     (),
      .s_axi_bresp                   (),
      .s_axi_bvalid                  (),
      .s_axi_bready                  (s_axi_bready),
      .s_axi_arid                    (s_axi_arid),
      .s_axi_araddr                  (s_axi_araddr),
      .s_axi_arlen                   (s_axi_arlen),
      .s_axi_arsize                  (s_axi_arsize),
      .s_axi_arburst                 (s_axi_arburst),
      .s_axi_arvalid                 (s_axi_arvalid),
      .s_axi_arready                 (),
      .s_axi_rid                     (),
      .s_axi_rdata                   (),
      .s_axi_rresp                   (),
      .s_axi_rlast                   (),
      .s_axi_rvalid                  (),
      .s_axi_rready                  (s_axi_rready),
      .ctrl_table_swap_valid         (swap_valid),
      .ctrl_table_swap_tables        (swap_tables),
      .ctrl_table_complete_valid     (complete_valid),
      .ctrl_table_complete_tables    (complete_tables),
      .table_ctrl_active             (active),
      .table_ctrl_valid              (valid),
      .table_ctrl_slice_valid        (),
      .table_ctrl_complete           (),
      .table_ctrl_pending            (pending),
      .table_ctrl_owned              (),
      .table_ctrl_locked             (),
      .table_ctrl_events             (events),
      .capture_table_own             (own),
      .capture_table_own_set         (own_set),
      .capture_table_own_table       (own_table),
      .capture_table_wr_valid        (capture_wr_valid),
      .capture_table_wr_chan         (capture_wr_chan),
      .capture_table_wr_data         (capture_wr_data),
      .capture_table_done            (table_done),
      .capture_table_prior_valid     (capture_prior_valid),
      .capture_table_prior_chan      (capture_prior_chan),
      .table_capture_prior_ready     (),
      .table_capture_prior_rsp_valid (),
      .table_capture_prior_rsp_offset(),
      .tracker_table_rd_valid        (tracker_rd_valid),
      .tracker_table_rd_conv         (tracker_rd_conv),
      .table_tracker_rd_ready        (),
      .table_tracker_rd_rsp_valid    (),
      .table_tracker_rd_rsp_word     (),
      .tracker_table_wr_valid        (tracker_wr_valid),
      .tracker_table_wr_conv         (tracker_wr_conv),
      .tracker_table_wr_word         (tracker_wr_word),
      .tracker_table_done            (tracker_done),
      .table_tracker_mask            ()
  );

  // Start from reset
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Give the datapath one beat kind per cycle, slice reads on samples only
  always @(*) begin
    assume ((correct_table_req.sample + correct_table_req.header +
             correct_table_req.trailer) <= 2'd1);
    assume (!correct_table_req.slice || correct_table_req.sample);
  end

  // Follow the view at the table-read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_s1 <= '0;
      view_open  <= 1'b0;
    end else begin
      request_s1 <= correct_table_req;
      if (request_s1.header) begin
        view_open <= 1'b1;
      end else if (request_s1.trailer) begin
        view_open <= 1'b0;
      end
    end
  end

  assign window = !request_s1.sample && !request_s1.trailer && (request_s1.header || !view_open);

  // Record the banks that a view starts with, after the swaps taken at its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_banks <= '0;
    end else if (window) begin
      view_banks <= active ^ pending;
    end
  end

  // Model the owners and locks from the capture state and the registers at arm
  assign capturing = (state == CAP_ARMED) || (state == CAP_PASS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_set  <= 1'b0;
      armed_flat <= 1'b0;
    end else if (capture_arm && !capturing) begin
      armed_set  <= cfg.cap_set;
      armed_flat <= cfg.cap_mode == CAP_FLAT;
    end
  end

  always @(*) begin
    capture_owns = '0;
    capture_owns[{1'b0, armed_set, armed_flat}] = capturing;
    capture_locks = '0;
    capture_locks[{1'b0, armed_set, 1'b0}] = capturing;
    tracker_owns = '0;
    tracker_owns[TBL_BIT_SLICE] = cfg.track_enable;
  end

  assign requested = swap_valid ? (swap_tables & TABLES_PRESENT) : '0;
  assign refused = requested & (capture_owns | capture_locks | tracker_owns);
  assign complete_refused = complete_valid &&
      ((complete_tables & TABLES_PRESENT & (capture_owns | tracker_owns)) != '0);

  // Remember the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_before <= 1'b0;
      active_before <= '0;
      pending_before <= '0;
      requested_before <= '0;
      refused_before <= '0;
      tracker_swap_before <= '0;
      command_refused_before <= 1'b0;
    end else begin
      window_before <= window;
      active_before <= active;
      pending_before <= pending;
      requested_before <= requested;
      refused_before <= refused;
      tracker_swap_before <= (tracker_done && cfg.track_enable) ? SLICE_BIT : '0;
      command_refused_before <= (refused != '0) || complete_refused;
    end
  end

  // Hold the capture ports to the model
  always @(*) begin
    if (rst_n) begin
      assert (own == capturing);
      assert (!capturing || ((own_set == armed_set) && ((own_table == TBL_FLAT) == armed_flat)));
    end
  end

  always @(*) begin
    if (rst_n && started) begin
      // Change a bank only at a view boundary, and only by a pending swap
      assert (window_before || (active == active_before));
      assert (((active ^ active_before) & ~pending_before) == '0);

      // Take every pending swap at the first boundary
      assert (!window_before || ((active ^ active_before) == pending_before));
      assert (!window_before ||
              ((pending & pending_before & ~requested_before & ~tracker_swap_before) == '0));

      // Keep a pending swap until it is taken
      assert (window_before || ((pending_before & ~pending) == '0));

      // Leave nothing pending for a refused request
      assert (((refused_before & ~pending_before & ~tracker_swap_before) & pending) == '0);

      // Leave an accepted request pending
      assert (((requested_before & ~refused_before) & ~pending) == '0);

      // Count a refused command once
      assert (events.cmd_refused == command_refused_before);
    end
  end

  // Serve every beat of an open view from the banks it started with
  always @(*) begin
    if (rst_n && started && view_open) begin
      assert (active == view_banks);
    end
  end

  // Keep the model of the read stage equal to the design's own
  always @(*) begin
    if (rst_n) begin
      assert (request_s1 == u_dut.request_s1);
      assert (view_open == u_dut.view_open);
    end
  end

endmodule
