// FIFO proof harness

module fifo_fv
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     input_push_valid,
    input logic [$bits(beat_t)-1:0] input_push_data,
    input logic                     input_pop_ready,
    input logic                     input_watch_pick,

    input logic                                 egress_push_valid,
    input logic [$bits(beat_kind_e)+AXIS_W-1:0] egress_push_data,
    input logic                                 egress_pop_ready,
    input logic                                 egress_watch_pick
);

  logic reset_done = 1'b0;

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Input FIFO and output FIFO as the datapath builds them
  fifo_watch #(
      .DEPTH(INGEST_FIFO_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_input (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(input_push_valid),
      .push_data (input_push_data),
      .pop_ready (input_pop_ready),
      .watch_pick(input_watch_pick)
  );

  fifo_watch #(
      .DEPTH(EGRESS_FIFO_DEPTH),
      .WIDTH($bits(beat_kind_e) + AXIS_W)
  ) u_egress (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(egress_push_valid),
      .push_data (egress_push_data),
      .pop_ready (egress_pop_ready),
      .watch_pick(egress_watch_pick)
  );

endmodule

module fifo_watch #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned WIDTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             watch_pick
);

  // Cycles from a stored entry to the head: read issue, two RAM stages
  localparam int unsigned FILL_LATENCY = 3;
  localparam int unsigned LATENCY_W = 3;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned BUBBLE_W = 3;

  // With pop_ready held high, the head refills from the RAM fast enough that a waiting entry sees
  // at most two cycles without a pop
  localparam int unsigned MAX_BUBBLES = 2;

  logic                 push_ready;
  logic                 pop_valid;
  logic [    WIDTH-1:0] pop_data;
  logic [  COUNT_W-1:0] count;
  logic                 push_fire;
  logic                 pop_fire;
  logic                 out_of_reset;
  logic [  COUNT_W-1:0] outstanding;
  logic                 watching;
  logic                 watched_left;
  logic [    WIDTH-1:0] watched_data;
  logic [  COUNT_W-1:0] watched_ahead;
  logic                 watched_pop;
  logic [LATENCY_W-1:0] starved_cycles;
  logic                 ready_since_pick;
  logic [ BUBBLE_W-1:0] bubbles;
  logic [  COUNT_W-1:0] ahead_at_pick;
  logic [  COUNT_W-1:0] watched_age;
  logic                 ready_always;
  logic                 pop_stalled_q;
  logic [    WIDTH-1:0] pop_data_q;

  vhc_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  // Count entries pushed and not yet popped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // Watch one arbitrary push and count the entries ahead of it
  assign watched_pop = watching && pop_fire && (watched_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching      <= 1'b0;
      watched_left  <= 1'b0;
      watched_ahead <= '0;
    end else if (!watching && !watched_left && push_fire && watch_pick) begin
      watching      <= 1'b1;
      watched_data  <= push_data;
      watched_ahead <= count - COUNT_W'(pop_fire);
    end else if (watching && pop_fire) begin
      if (watched_ahead == '0) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_ahead <= watched_ahead - 1'b1;
      end
    end
  end

  // Count cycles without a pop while the watched entry waits with pop_ready held high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_since_pick <= 1'b0;
      bubbles          <= '0;
      watched_age      <= '0;
    end else if (!watching && !watched_left && push_fire && watch_pick) begin
      ready_since_pick <= 1'b1;
      bubbles          <= '0;
      watched_age      <= COUNT_W'(1);
      ahead_at_pick    <= count - COUNT_W'(pop_fire);
    end else if (watching) begin
      ready_since_pick <= ready_since_pick && pop_ready;
      watched_age      <= watched_age + 1'b1;
      if (!pop_fire && (bubbles != '1)) begin
        bubbles <= bubbles + 1'b1;
      end
    end
  end

  // Note whether pop_ready has been high in every cycle since reset
  // The first cycle out of reset is left out, because push_ready is still low then and the
  // datapath's ready is registered in the same way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_always <= 1'b1;
    end else if (!pop_ready && out_of_reset) begin
      ready_always <= 1'b0;
    end
  end

  // Count cycles with entries stored but none offered
  always_ff @(posedge clk) begin
    if (!rst_n || pop_valid || (count == '0)) begin
      starved_cycles <= '0;
    end else if (starved_cycles != '1) begin
      starved_cycles <= starved_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    pop_stalled_q <= rst_n && pop_valid && !pop_ready;
    pop_data_q    <= pop_data;
  end

  // Count, full and empty
  always_comb begin
    if (rst_n) begin
      assert (count <= COUNT_W'(DEPTH));
      assert (count == outstanding);
      assert (!(count == COUNT_W'(DEPTH)) || !push_ready);
      assert (!(count == '0) || !pop_valid);
      assert (!out_of_reset || (push_ready == (count != COUNT_W'(DEPTH))));
    end
  end

  // Watched entry leaves once, in its place and intact
  always_comb begin
    if (rst_n) begin
      assert (!watched_pop || (pop_data == watched_data));
      assert (!watching || (watched_ahead < count));
    end
  end

  // Head held while stalled
  always_comb begin
    if (rst_n && pop_stalled_q) begin
      assert (pop_valid);
      assert (pop_data == pop_data_q);
    end
  end

  // Offer a stored entry within the fill latency
  always_comb begin
    if (rst_n) begin
      assert (starved_cycles <= LATENCY_W'(FILL_LATENCY));
    end
  end

  // Watched entry leaves after the entries ahead of it and at most two empty cycles
  always_comb begin
    if (rst_n && watching && ready_since_pick) begin
      assert (bubbles <= BUBBLE_W'(MAX_BUBBLES));
      assert (watched_age <= ahead_at_pick + COUNT_W'(MAX_BUBBLES + 1));
      assert (watched_age == COUNT_W'(1) + ahead_at_pick - watched_ahead + COUNT_W'(bubbles));
    end
  end

  // Hold no more than the prefetch depth while pop_ready has always been high
  always_comb begin
    if (rst_n && ready_always) begin
      assert (count <= COUNT_W'(PREFETCH_DEPTH));
    end
  end

  // Internal invariants that close the induction
  logic [COUNT_W-1:0] ram_count;
  logic [COUNT_W-1:0] prefetch_count;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] behind_prefetch;
  logic [INDEX_W-1:0] ram_slot;
  logic [        1:0] prefetch_slot;

  assign ram_count = COUNT_W'(u_fifo.g_ram.ram_count);
  assign prefetch_count = COUNT_W'(u_fifo.g_ram.prefetch_count);
  assign in_flight = COUNT_W'(u_fifo.g_ram.read_valid_s1) + COUNT_W'(u_fifo.g_ram.read_valid_s2);
  assign behind_prefetch = watched_ahead - prefetch_count;
  assign prefetch_slot = u_fifo.g_ram.prefetch_read_index + 2'(watched_ahead);
  assign ram_slot = u_fifo.g_ram.ram_read_index + INDEX_W'(behind_prefetch - in_flight);

  always_comb begin
    if (rst_n) begin
      assert (ram_count <= COUNT_W'(DEPTH));
      assert (count == ram_count + prefetch_count + in_flight);
      assert (prefetch_count + in_flight <= COUNT_W'(PREFETCH_DEPTH));
      assert (INDEX_W'(u_fifo.g_ram.ram_write_index - u_fifo.g_ram.ram_read_index)
          == INDEX_W'(ram_count));
      assert (2'(u_fifo.g_ram.prefetch_write_index - u_fifo.g_ram.prefetch_read_index)
          == 2'(prefetch_count));
      assert (u_fifo.g_ram.u_storage.read_valid_s1 == u_fifo.g_ram.read_valid_s1);
      assert (!u_fifo.g_ram.read_valid_s1 || !u_fifo.g_ram.read_valid_s2
          || (u_fifo.g_ram.prefetch_count != 3'(PREFETCH_DEPTH)));
    end

    // Locate the watched entry: prefetch buffer, RAM output stages, then RAM
    if (rst_n && watching) begin
      if (watched_ahead < prefetch_count) begin
        assert (u_fifo.g_ram.prefetch_entries[prefetch_slot] == watched_data);
      end else if (u_fifo.g_ram.read_valid_s2 && (behind_prefetch == '0)) begin
        assert (u_fifo.g_ram.u_storage.rdata == watched_data);
      end else if (u_fifo.g_ram.read_valid_s1
          && (behind_prefetch == COUNT_W'(u_fifo.g_ram.read_valid_s2))) begin
        assert (u_fifo.g_ram.u_storage.g_flops.read_data_s1 == watched_data);
      end else begin
        assert (u_fifo.g_ram.u_storage.g_flops.memory[ram_slot] == watched_data);
      end
    end
  end

endmodule
