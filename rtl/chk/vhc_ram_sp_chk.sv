// Single-port RAM checker

module vhc_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ce,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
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
  ce_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(ce));

  we_known :
  assert property (@(posedge clk) disable iff (checks_off) ce |-> !$isunknown(we));

  addr_known :
  assert property (@(posedge clk) disable iff (checks_off) ce |-> !$isunknown(addr));

  wdata_known :
  assert property (@(posedge clk) disable iff (checks_off) ce && we |-> !$isunknown(wdata));

  // Address in range
  if (DEPTH < 2 ** ADDR_W) begin : g_range
    addr_in_range :
    assert property (@(posedge clk) disable iff (checks_off) ce |-> addr < ADDR_W'(DEPTH));
  end

endmodule
