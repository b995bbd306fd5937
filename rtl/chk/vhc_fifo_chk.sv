// FIFO checker

module vhc_fifo_chk #(
    parameter  int unsigned DEPTH        = 16,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned FILL_LATENCY = 3,
    localparam int unsigned COUNT_W      = $clog2(DEPTH) + 1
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
  localparam int STARVED_W = 8;

  // With pop_ready held high, the head refills from the RAM fast enough that a waiting word sees
  // at most two cycles without a pop, and the queue never holds more than the prefetch buffer
  localparam int MAX_BUBBLES = 2;
  localparam int READY_DEPTH = 4;
  localparam logic [TOTAL_W-1:0] EXTRA_WAIT = MAX_BUBBLES + 1;

  logic                 push_fire;
  logic                 pop_fire;
  logic                 pop_stalled;
  logic                 out_of_reset;
  logic [  TOTAL_W-1:0] pushed_total;
  logic [  TOTAL_W-1:0] popped_total;
  logic                 tracking;
  logic                 tracked_pop;
  logic [  TOTAL_W-1:0] tracked_sequence;
  logic [    WIDTH-1:0] tracked_data;
  logic [STARVED_W-1:0] starved_cycles;
  logic                 tracked_ready;
  logic [  TOTAL_W-1:0] tracked_ahead;
  logic [  TOTAL_W-1:0] tracked_age;
  logic                 ready_always;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic                 reset_armed;
  logic                 reset_seen;
  logic                 checks_off;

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
      tracked_ahead <= pushed_total - popped_total - TOTAL_W'(pop_fire);
    end
  end

  // Time the tracked word while pop_ready stays high
  always_ff @(posedge clk) begin
    if (push_fire && !tracking) begin
      tracked_ready <= 1'b1;
      tracked_age   <= TOTAL_W'(1'b1);
    end else begin
      tracked_ready <= tracked_ready && pop_ready;
      tracked_age   <= tracked_age + 1'b1;
    end
  end

  // Leave out the first cycle after reset, in which push_ready is still low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_always <= 1'b1;
    end else if (!pop_ready && out_of_reset) begin
      ready_always <= 1'b0;
    end
  end

  // Count cycles with entries stored but none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starved_cycles <= '0;
    end else if (pop_valid || count == '0) begin
      starved_cycles <= '0;
    end else if (starved_cycles != '1) begin
      starved_cycles <= starved_cycles + 1'b1;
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

  // Stored entry offered within the fill latency
  head_filled :
  assert property (@(posedge clk) disable iff (checks_off) starved_cycles <= STARVED_W'(FILL_LATENCY));

  tracked_word_timely :
  assert property (@(posedge clk) disable iff (checks_off)
      tracking && tracked_ready |-> tracked_age <= tracked_ahead + EXTRA_WAIT);

  ready_queue_short :
  assert property (@(posedge clk) disable iff (checks_off) ready_always |-> count <= COUNT_W'(READY_DEPTH));

  // Tracked word leaves intact
  tracked_word_intact :
  assert property (@(posedge clk) disable iff (checks_off) tracked_pop |-> pop_data == tracked_data);

endmodule
