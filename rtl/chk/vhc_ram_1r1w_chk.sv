// One-read one-write RAM checker

module vhc_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic reset_armed;
  logic reset_seen;
  logic checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Control known out of reset
  re_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(re));

  we_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(we));

  raddr_known :
  assert property (@(posedge clk) disable iff (checks_off) re |-> !$isunknown(raddr));

  waddr_known :
  assert property (@(posedge clk) disable iff (checks_off) we |-> !$isunknown(waddr));

  wdata_known :
  assert property (@(posedge clk) disable iff (checks_off) we |-> !$isunknown(wdata));

  // Address in range
  if (DEPTH < 2 ** ADDR_W) begin : g_range
    raddr_in_range :
    assert property (@(posedge clk) disable iff (checks_off) re |-> raddr < ADDR_W'(DEPTH));

    waddr_in_range :
    assert property (@(posedge clk) disable iff (checks_off) we |-> waddr < ADDR_W'(DEPTH));
  end

  // Never read and write one word together
  no_read_write_collision :
  assert property (@(posedge clk) disable iff (checks_off) re && we |-> raddr != waddr);

endmodule
