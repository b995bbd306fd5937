// Bad-channel cover points

module vhc_cover_badchan
  import vhc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                correct_badchan_valid,
    input logic [COLUMN_W-1:0] column,
    input logic                in_bad
);

  localparam logic [COLUMN_W-1:0] FIRST_COLUMN = '0;
  localparam logic [COLUMN_W-1:0] LAST_COLUMN = '1;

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

  // Bad channel at either end of its row
  bad_channel_first_column :
  cover property (@(posedge clk) disable iff (checks_off)
      correct_badchan_valid && in_bad && column == FIRST_COLUMN);

  bad_channel_last_column :
  cover property (@(posedge clk) disable iff (checks_off)
      correct_badchan_valid && in_bad && column == LAST_COLUMN);

endmodule
