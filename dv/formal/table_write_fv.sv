// Table write protection proof

module table_write_fv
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

  tbl_vec_t                active;
  logic     [TBL_BITS-1:0] bank0_write;
  logic     [TBL_BITS-1:0] bank1_write;
  tbl_vec_t                write_before;
  tbl_vec_t                write_bank_before;
  logic                    started;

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

  // Collect the write enables of every RAM
  assign bank0_write = {
    u_dut.u_slice.ram_we[0],
    u_dut.g_set[1].u_flat.ram_we[0],
    u_dut.g_set[1].u_dark.ram_we[0],
    u_dut.g_set[0].u_flat.ram_we[0],
    u_dut.g_set[0].u_dark.ram_we[0]
  };

  assign bank1_write = {
    u_dut.u_slice.ram_we[1],
    u_dut.g_set[1].u_flat.ram_we[1],
    u_dut.g_set[1].u_dark.ram_we[1],
    u_dut.g_set[0].u_flat.ram_we[1],
    u_dut.g_set[0].u_dark.ram_we[1]
  };

  // Remember the writes of the last cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_before <= '0;
      write_bank_before <= '0;
    end else begin
      write_before <= bank0_write | bank1_write;
      write_bank_before <= bank1_write;
    end
  end

  // Check every table
  for (genvar index = 0; index < TBL_BITS; index++) begin : g_table
    // Write only the bank that is the shadow in this cycle
    always @(*) begin
      if (rst_n) begin
        assert (!bank0_write[index] || active[index]);
        assert (!bank1_write[index] || !active[index]);
      end
    end

    // Write no bank that turns active at this edge
    always @(*) begin
      if (rst_n) begin
        assert (!write_before[index] || (active[index] != write_bank_before[index]));
      end
    end
  end

endmodule
