// Reciprocal checker

module vhc_recip_chk
  import vhc_pkg::*;
#(
    parameter int unsigned TAG_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [  RECIP_IN_W-1:0] in_operand,
    input logic [       TAG_W-1:0] in_tag,
    input logic                    out_valid,
    input logic [RECIP_MANT_W-1:0] out_mant,
    input logic [ RECIP_EXP_W-1:0] out_exp,
    input logic [       TAG_W-1:0] out_tag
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

  localparam logic [RECIP_MANT_W-1:0] MANT_ONE = RECIP_MANT_W'(1) << (RECIP_MANT_W - 1);
  localparam logic [RECIP_MANT_W-1:0] MANT_HALF = RECIP_MANT_W'(1) << (RECIP_MANT_W - 2);

  logic [RECIP_LAT-1:0] valid_history;
  logic [RECIP_IN_W-1:0] operand_history[RECIP_LAT];
  logic [TAG_W-1:0] tag_history[RECIP_LAT];
  logic [RECIP_IN_W-1:0] operand_out;
  logic [RECIP_EXP_W-1:0] exponent_out;

  // Delay the requests by the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[RECIP_LAT-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    operand_history[0] <= in_operand;
    tag_history[0] <= in_tag;
    for (int unsigned stage = 1; stage < RECIP_LAT; stage++) begin
      operand_history[stage] <= operand_history[stage-1];
      tag_history[stage] <= tag_history[stage-1];
    end
  end

  // Find the leading one of the operand now leaving
  assign operand_out = operand_history[RECIP_LAT-1];

  always_comb begin
    exponent_out = '0;
    for (int unsigned bit_index = 0; bit_index < RECIP_IN_W; bit_index++) begin
      if (operand_out[bit_index]) begin
        exponent_out = RECIP_EXP_W'(bit_index);
      end
    end
  end

  // Requests
  in_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(in_valid));

  operand_nonzero :
  assert property (@(posedge clk) disable iff (checks_off) in_valid |-> !$isunknown(
      in_operand
  ) && in_operand != '0);

  // Fixed latency
  out_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(out_valid));

  out_valid_delayed :
  assert property (@(posedge clk) disable iff (checks_off) out_valid == valid_history[RECIP_LAT-1]);

  // Results
  out_known :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> !$isunknown(
      {out_mant, out_exp, out_tag}
  ));

  out_tag_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> out_tag == tag_history[RECIP_LAT-1]);

  out_exp_matches :
  assert property (@(posedge clk) disable iff (checks_off) out_valid |-> out_exp == exponent_out);

  // Rounding to nearest can bring a quotient just above one half down to exactly one half.
  out_mant_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> out_mant >= MANT_HALF && out_mant <= MANT_ONE);

  power_of_two_exact :
  assert property (@(posedge clk) disable iff (checks_off) out_valid && $onehot(
      operand_out
  ) |-> out_mant == MANT_ONE);

endmodule
