// Table read progress proof

module table_read_fv
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free inputs of the table manager
    input cfg_t                         cfg,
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
    input logic                         capture_own,
    input logic                         capture_own_set,
    input chan_table_e                  capture_own_table,
    input logic                         capture_wr_valid,
    input logic        [    CHAN_W-1:0] capture_wr_chan,
    input logic        [      GAIN_W:0] capture_wr_data,
    input logic                         capture_done,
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

  localparam int unsigned WAIT_W = 4;
  localparam int unsigned FIRST_BEAT_BOUND = 4;
  localparam int unsigned ELAPSED_W = 4;

  tbl_vec_t                             active;
  logic                                 s_axi_arready;
  logic                                 s_axi_rvalid;
  logic                                 started;

  tbl_vec_t                             axi_read;
  tbl_vec_t                             shadow_read;
  tbl_vec_t                             active_read;
  tbl_vec_t                             owner_write;
  tbl_vec_t                             datapath_read;
  tbl_vec_t                             served;
  logic     [ TBL_BITS-1:0][WAIT_W-1:0] free_waits;
  logic                                 idle;
  logic                                 quiet;
  logic                                 tracking;
  logic     [ELAPSED_W-1:0]             elapsed;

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
      .s_axi_arready                 (s_axi_arready),
      .s_axi_rid                     (),
      .s_axi_rdata                   (),
      .s_axi_rresp                   (),
      .s_axi_rlast                   (),
      .s_axi_rvalid                  (s_axi_rvalid),
      .s_axi_rready                  (s_axi_rready),
      .ctrl_table_swap_valid         (swap_valid),
      .ctrl_table_swap_tables        (swap_tables),
      .ctrl_table_complete_valid     (complete_valid),
      .ctrl_table_complete_tables    (complete_tables),
      .table_ctrl_active             (active),
      .table_ctrl_valid              (),
      .table_ctrl_slice_valid        (),
      .table_ctrl_complete           (),
      .table_ctrl_pending            (),
      .table_ctrl_owned              (),
      .table_ctrl_locked             (),
      .table_ctrl_events             (),
      .capture_table_own             (capture_own),
      .capture_table_own_set         (capture_own_set),
      .capture_table_own_table       (capture_own_table),
      .capture_table_wr_valid        (capture_wr_valid),
      .capture_table_wr_chan         (capture_wr_chan),
      .capture_table_wr_data         (capture_wr_data),
      .capture_table_done            (capture_done),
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

  // Take every read beat at once
  always @(*) begin
    assume (s_axi_rready);
  end

  // Sort each AXI read of a table memory by the role of its bank
  for (genvar index = 0; index < TBL_BITS; index++) begin : g_table
    assign axi_read[index] = u_dut.axi_bank_valid[index] && !u_dut.axi_bank_write;
    assign shadow_read[index] = axi_read[index] && (u_dut.axi_bank_select != active[index]);
    assign active_read[index] = axi_read[index] && (u_dut.axi_bank_select == active[index]);
    assign owner_write[index] = u_dut.engine_write_valid[index];
    assign datapath_read[index] = u_dut.datapath_read_s1[index];
    assign served[index] = u_dut.bank_axi_ready[index];

    // Count the cycles an active read waits although the datapath leaves the memory free
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_waits[index] <= '0;
      end else if (!active_read[index] || served[index]) begin
        free_waits[index] <= '0;
      end else if (!datapath_read[index] && (free_waits[index] != '1)) begin
        free_waits[index] <= free_waits[index] + 1'b1;
      end
    end

    always @(*) begin
      if (rst_n && started) begin
        // Serve a shadow read at once unless the owner writes in that cycle
        assert (!shadow_read[index] || owner_write[index] || served[index]);

        // Serve an active read by the second cycle in which the datapath does not read
        assert (free_waits[index] <= WAIT_W'(1));

        // Give AXI the turn after it has waited once
        assert ((free_waits[index] == '0) || u_dut.axi_turn[index]);
      end
    end
  end

  // Time a read from its address to its first beat on a quiet, idle slave
  assign idle = (u_dut.u_axi.burst_state == 3'd0) && !u_dut.u_axi.write_addr_full &&
      !u_dut.u_axi.read_addr_full && !u_dut.u_axi.read_valid_s1 && !u_dut.u_axi.read_valid_s2 &&
      !s_axi_rvalid;
  assign quiet = !s_axi_awvalid && (correct_table_req == '0) && !capture_wr_valid &&
      !capture_prior_valid && !tracker_wr_valid && !tracker_rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      elapsed  <= '0;
    end else if (!tracking) begin
      tracking <= s_axi_arvalid && s_axi_arready && idle && quiet;
      elapsed  <= '0;
    end else if (!quiet || s_axi_rvalid) begin
      tracking <= 1'b0;
    end else begin
      elapsed <= elapsed + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && started && tracking) begin
      // Return the first beat within five cycles of the address handshake
      assert (elapsed <= ELAPSED_W'(FIRST_BEAT_BOUND));
    end
  end

endmodule
