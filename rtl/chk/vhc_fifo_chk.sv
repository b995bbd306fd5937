// FIFO checker

module vhc_fifo_chk #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  localparam int TOTAL_W = 32;

  logic               push_fire;
  logic               pop_fire;
  logic               pop_stalled;
  logic               out_of_reset;
  logic [TOTAL_W-1:0] pushed_total;
  logic [TOTAL_W-1:0] popped_total;
  logic               tracking;
  logic               tracked_pop;
  logic [TOTAL_W-1:0] tracked_sequence;
  logic [  WIDTH-1:0] tracked_data;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic               reset_armed;
  logic               reset_seen;
  logic               checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign pop_stalled = pop_valid && !pop_ready;
  assign tracked_pop = tracking && pop_fire && (popped_total == tracked_sequence);

  // Count transfers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total <= '0;
    end else if (push_fire) begin
      pushed_total <= pushed_total + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_total <= '0;
    end else if (pop_fire) begin
      popped_total <= popped_total + 1'b1;
    end
  end

  // Follow one word at a time through the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracked_pop) begin
      tracking <= 1'b0;
    end else if (push_fire && !tracking) begin
      tracking <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire && !tracking) begin
      tracked_sequence <= pushed_total;
      tracked_data <= push_data;
    end
  end

  // Handshake inputs known
  push_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(push_valid));

  pop_ready_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(pop_ready));

  push_data_known :
  assert property (@(posedge clk) disable iff (checks_off) push_valid |-> !$isunknown(push_data));

  // Full and empty
  no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) count == COUNT_W'(DEPTH) |-> !push_ready);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) count == '0 |-> !pop_valid);

  ready_when_room :
  assert property (@(posedge clk) disable iff (checks_off)
      out_of_reset && count != COUNT_W'(DEPTH) |-> push_ready);

  // Count consistent with transfers
  count_in_range :
  assert property (@(posedge clk) disable iff (checks_off) count <= COUNT_W'(DEPTH));

  count_matches_transfers :
  assert property (@(posedge clk) disable iff (checks_off)
      pushed_total - popped_total == TOTAL_W'(count));

  // Head held while stalled
  pop_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) pop_stalled |=> pop_valid);

  pop_data_held :
  assert property (@(posedge clk) disable iff (checks_off) pop_stalled |=> $stable(pop_data));

  // Tracked word leaves intact
  tracked_word_intact :
  assert property (@(posedge clk) disable iff (checks_off) tracked_pop |-> pop_data == tracked_data);

endmodule
