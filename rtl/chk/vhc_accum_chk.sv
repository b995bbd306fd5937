// Accumulator checker

module vhc_accum_chk
  import vhc_pkg::*;
#(
    parameter int unsigned PASS_LAT = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic            engine_accum_valid,
    input logic            capture_accum_end_valid,
    input logic            engine_accum_pass_valid,
    input logic            accum_engine_pass_valid,
    input logic [1:0]      committed,
    input logic [1:0][1:0] read_request,
    input logic [1:0][1:0] write_request
);

  logic                reset_armed;

  logic                reset_seen;
  logic                checks_off;
  logic [PASS_LAT-1:0] pass_history;

  // Arm after the first reset
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Delay pass reads by the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_history <= '0;
    end else begin
      pass_history <= {pass_history[PASS_LAT-2:0], engine_accum_pass_valid};
    end
  end

  // Requests known and one source per cycle
  requests_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {engine_accum_valid, capture_accum_end_valid, engine_accum_pass_valid}
  ));

  one_source :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {engine_accum_valid, capture_accum_end_valid, engine_accum_pass_valid}
  ));

  // Pass read latency
  pass_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      accum_engine_pass_valid == pass_history[PASS_LAT-1]);

  // Each bank memory is single-port and the committed bank is read only
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      ram_read_write_apart :
      assert property (@(posedge clk) disable iff (checks_off)
          !(read_request[bank][half] && write_request[bank][half]));

      committed_not_written :
      assert property (@(posedge clk) disable iff (checks_off)
          write_request[bank][half] |-> committed[half] != 1'(bank));
    end
  end

endmodule
