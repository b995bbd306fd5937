// Stuck-code history checker

module vhc_ingest_stuck_chk #(
    localparam int unsigned BANKS  = 2,
    localparam int unsigned HALVES = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [BANKS-1:0]             primed,
    input logic [BANKS-1:0][HALVES-1:0] ram_read,
    input logic [BANKS-1:0][HALVES-1:0] ram_write
);

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is checked before the edge after it.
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

  // A single-port half never has a read and a write in one cycle
  no_read_write_meeting :
  assert property (@(posedge clk) disable iff (checks_off) (ram_read & ram_write) == '0);

  // A primed bank stays primed until reset
  primed_kept :
  assert property (@(posedge clk) disable iff (checks_off) ($past(primed) & ~primed) == '0);

  // One lookup and one write at most per cycle
  one_read :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(ram_read));

  one_write :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(ram_write));

endmodule
