// Register and event cover points

module vhc_cover_ctrl
  import vhc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic    [APB_ADDR_W-1:2] paddr_word,
    input logic    [           3:0] pstrb,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     apb_addr_hit,
    // verilator lint_off UNUSEDSIGNAL
    input events_t                  unit_ctrl_events
    // verilator lint_on UNUSEDSIGNAL
);

  logic                  reset_armed;
  logic                  reset_seen;
  logic                  checks_off;
  logic                  access_done;
  logic [APB_ADDR_W-1:0] word_addr;
  logic                  read_only;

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

  // Classify the completing access
  assign access_done = psel && penable && pready;
  assign word_addr = {paddr_word, 2'b00};
  assign read_only = word_addr inside {12'h000, 12'h004, 12'h00C, 12'h018, 12'h01C, 12'h020,
                                       12'h04C, 12'h050, 12'h0A4};

  // Register access kinds
  register_read :
  cover property (@(posedge clk) disable iff (checks_off) access_done && !pwrite && !pslverr);

  register_write :
  cover property (@(posedge clk) disable iff (checks_off)
      access_done && pwrite && !pslverr && !read_only);

  read_only_write :
  cover property (@(posedge clk) disable iff (checks_off)
      access_done && pwrite && !pslverr && read_only);

  partial_strobe_write :
  cover property (@(posedge clk) disable iff (checks_off)
      access_done && pwrite && pstrb != 4'hF && apb_addr_hit && pslverr);

  undefined_address_read :
  cover property (@(posedge clk) disable iff (checks_off)
      access_done && !pwrite && !apb_addr_hit && pslverr);

  undefined_address_write :
  cover property (@(posedge clk) disable iff (checks_off)
      access_done && pwrite && !apb_addr_hit && pslverr);

  // Error classes of the input stream
  crc_error :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.crc_err);

  view_number_gap :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.gap);

  short_view :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.short_view);

  long_view :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.long_view);

  header_without_trailer :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.no_trailer);

  orphan_beat :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.orphan);

  stuck_code :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.stuck);

  saturated_code :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.sat);

  slice_tag_error :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.tag_err);

  // Refused arm
  arm_refused :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.arm_refused);

  // Corner cases seen as events
  same_kv_twice :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.kv_seq);

  leakage_frame_in_dark_capture :
  cover property (@(posedge clk) disable iff (checks_off) unit_ctrl_events.leak_frame);

endmodule
