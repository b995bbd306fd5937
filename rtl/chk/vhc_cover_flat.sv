// Flat capture cover points

module vhc_cover_flat
  import vhc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        accum_flat_pass_valid,
    input logic signed [ACC_SUM_W-1:0] accum_flat_pass_sum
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

  // Flat sum at or below the offset reaches the gain pass
  flat_at_or_below_offset :
  cover property (@(posedge clk) disable iff (checks_off)
      accum_flat_pass_valid && accum_flat_pass_sum <= 0);

endmodule
