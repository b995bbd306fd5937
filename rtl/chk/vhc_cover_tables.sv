// Table manager cover points

module vhc_cover_tables
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      view_open,
    input tbl_vec_t                  swap_accept,
    input tbl_vec_t                  swap_refuse,
    input tbl_vec_t                  complete_refuse,
    input tbl_vec_t                  swap_take,
    input tbl_vec_t                  pending_swap,
    input tbl_vec_t                  active_bank,
    input tbl_vec_t                  datapath_read,
    input tbl_vec_t                  engine_read_valid,
    input tbl_vec_t                  engine_write_valid,
    input tbl_vec_t                  axi_bank_valid,
    input logic                      axi_bank_write,
    input logic                      axi_bank_select,
    input logic                      axi_error_write_beat,
    input tbl_vec_t                  axi_beat_tables,
    input logic                      axi_beat_owned,
    input logic                      axi_beat_pending,
    input logic                      axi_beat_active,
    input logic                      capture_table_own,
    input logic                      capture_table_wr_valid,
    input logic                      capture_table_prior_valid,
    input logic                      capture_table_done,
    input logic                      tracker_owns,
    input logic                      tracker_table_rd_valid,
    input logic                      tracker_table_wr_valid,
    input logic                      tracker_table_done,
    input logic     [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                      s_axi_awvalid,
    input logic                      s_axi_awready,
    input logic     [           1:0] s_axi_bresp,
    input logic                      s_axi_bvalid,
    input logic                      s_axi_bready,
    input logic     [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                      s_axi_arvalid,
    input logic                      s_axi_arready,
    input logic     [           1:0] s_axi_rresp,
    input logic                      s_axi_rvalid,
    input logic                      s_axi_rready
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam tbl_vec_t CHANNEL_TABLES = (NUM_SETS > 1) ? 5'b01111 : 5'b00011;
  localparam tbl_vec_t SLICE_TABLE = tbl_vec_t'(1 << TBL_BIT_SLICE);

  logic     reset_armed;
  logic     reset_seen;
  logic     checks_off;
  logic     capture_pass;
  logic     tracker_walk;
  tbl_vec_t axi_read;
  tbl_vec_t axi_active;
  logic     owner_write_refused;
  logic     pending_write_refused;

  // Count only after the first reset
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Follow the capture pass and the tracker walk from their first table access to their end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_pass <= 1'b0;
    end else if (!capture_table_own || capture_table_done) begin
      capture_pass <= 1'b0;
    end else if (capture_table_wr_valid || capture_table_prior_valid) begin
      capture_pass <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_walk <= 1'b0;
    end else if (!tracker_owns || tracker_table_done) begin
      tracker_walk <= 1'b0;
    end else if (tracker_table_rd_valid || tracker_table_wr_valid) begin
      tracker_walk <= 1'b1;
    end
  end

  // Classify the AXI beat at the banks
  for (genvar index = 0; index < TBL_BITS; index++) begin : g_table
    assign axi_active[index] = axi_bank_select == active_bank[index];
  end

  assign axi_read = axi_bank_write ? '0 : axi_bank_valid;
  assign owner_write_refused = axi_error_write_beat && axi_beat_owned && !axi_beat_active;
  assign pending_write_refused = axi_error_write_beat && axi_beat_pending && !axi_beat_owned &&
      !axi_beat_active;

  // Swap requested while a view is open at the table-read stage
  swap_requested_mid_view :
  cover property (@(posedge clk) disable iff (checks_off) |swap_accept && view_open);

  // Refused table commands
  swap_refused :
  cover property (@(posedge clk) disable iff (checks_off) |swap_refuse);

  complete_refused :
  cover property (@(posedge clk) disable iff (checks_off) |complete_refuse);

  // AXI error responses
  write_slverr :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axi_bvalid && s_axi_bready && s_axi_bresp == RESP_SLVERR);

  write_decerr :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axi_bvalid && s_axi_bready && s_axi_bresp == RESP_DECERR);

  read_slverr :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid && s_axi_rready && s_axi_rresp == RESP_SLVERR);

  read_decerr :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid && s_axi_rready && s_axi_rresp == RESP_DECERR);

  // AXI read of an active bank and the datapath
  active_read_meets_datapath :
  cover property (@(posedge clk) disable iff (checks_off) |(axi_read & axi_active & datapath_read));

  // AXI read of the shadow and the owner's write
  shadow_read_meets_capture_pass :
  cover property (@(posedge clk) disable iff (checks_off)
      |(axi_read & ~axi_active & engine_write_valid & CHANNEL_TABLES));

  shadow_read_meets_tracker_walk :
  cover property (@(posedge clk) disable iff (checks_off)
      |(axi_read & ~axi_active & engine_write_valid & SLICE_TABLE));

  // AXI write to a shadow that the capture pass or the tracker walk owns
  write_meets_capture_pass :
  cover property (@(posedge clk) disable iff (checks_off)
      owner_write_refused && capture_pass && |(axi_beat_tables & CHANNEL_TABLES));

  write_meets_tracker_walk :
  cover property (@(posedge clk) disable iff (checks_off)
      owner_write_refused && tracker_walk && |(axi_beat_tables & SLICE_TABLE));

  // AXI access to a table with a swap pending or taken
  read_meets_swap :
  cover property (@(posedge clk) disable iff (checks_off) |(axi_read & (pending_swap | swap_take)));

  write_meets_swap :
  cover property (@(posedge clk) disable iff (checks_off) pending_write_refused);

  // Engine reads of an active bank and the datapath
  prior_read_meets_datapath :
  cover property (@(posedge clk) disable iff (checks_off)
      |(engine_read_valid & datapath_read & CHANNEL_TABLES));

  tracker_read_meets_datapath :
  cover property (@(posedge clk) disable iff (checks_off)
      |(engine_read_valid & datapath_read & SLICE_TABLE));

  // AXI write and read addresses of one entry accepted together
  write_and_read_one_address :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axi_awvalid && s_axi_awready && s_axi_arvalid && s_axi_arready &&
      s_axi_awaddr == s_axi_araddr);

endmodule
