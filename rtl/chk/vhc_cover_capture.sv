// Capture cover points

module vhc_cover_capture
  import vhc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                tap_trailer,
    input logic                tap_crc_error,
    input logic                decide_s1,
    input logic                accept_s1,
    input logic [FRAMES_W-1:0] accepted,
    input logic [FRAMES_W-1:0] cap_frames
);

  logic reset_armed;
  logic reset_seen;
  logic checks_off;
  logic crc_error_s1;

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

  // Keep the CRC result of the frame being decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_error_s1 <= 1'b0;
    end else if (tap_trailer) begin
      crc_error_s1 <= tap_crc_error;
    end
  end

  // Discard the frame that would have been the last one
  crc_failure_on_last_frame :
  cover property (@(posedge clk) disable iff (checks_off)
      decide_s1 && !accept_s1 && crc_error_s1 && accepted + 1'b1 == cap_frames);

endmodule
