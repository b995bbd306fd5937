// Compressor framing cover points

module vhc_pc_cover_frame
  import vhc_pc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   s_axis_tuser,
    input logic                   s_axis_tlast,
    input logic                   view_open,
    input logic                   view_drop,
    input logic                   close_by_header,
    input logic                   close_by_limit,
    input logic                   orphan_beat,
    input logic                   open_view,
    input logic                   ctrl_frame_enable,
    input logic [PC_CREDIT_W-1:0] credits
);

  logic reset_armed;
  logic reset_seen;
  logic checks_off;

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

  // Views closed without their trailer
  closing_header_compressed :
  cover property (@(posedge clk) disable iff (checks_off) close_by_header && !view_drop);

  closing_header_dropped :
  cover property (@(posedge clk) disable iff (checks_off) close_by_header && view_drop);

  closing_at_sample_limit :
  cover property (@(posedge clk) disable iff (checks_off) close_by_limit);

  // Beats outside a view
  orphan_sample :
  cover property (@(posedge clk) disable iff (checks_off)
      orphan_beat && !s_axis_tlast && !close_by_limit);

  orphan_trailer :
  cover property (@(posedge clk) disable iff (checks_off) orphan_beat && s_axis_tlast);

  // Views taken while disabled
  disabled_view :
  cover property (@(posedge clk) disable iff (checks_off) open_view && !ctrl_frame_enable);

  disabled_view_sample :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && s_axis_tready && !s_axis_tuser && view_open && view_drop);

  // Input held because the output buffer is full
  output_full :
  cover property (@(posedge clk) disable iff (checks_off)
      s_axis_tvalid && !s_axis_tready && credits < PC_CREDIT_W'(PC_RESERVE_MAX));

endmodule
