// Photon-counting stencil frame queue proof

module pcd_stencil_frames_fv #(
    localparam int unsigned DEPTH = 8,
    localparam int unsigned WIDTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Free pushes and pops, and the choice of the watched entry
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             watch_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_INDEX_W = $clog2(HEAD_DEPTH);

  logic               reset_done = 1'b0;
  logic               out_of_reset;
  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] outstanding;
  logic               watching;
  logic               watched_left;
  logic [  WIDTH-1:0] watched_data;
  logic [COUNT_W-1:0] watched_ahead;
  logic               watched_pop;
  logic               pop_stalled_q;
  logic [  WIDTH-1:0] pop_data_q;

  vhc_pcd_stencil_frame_queue #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_queue (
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

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    out_of_reset <= rst_n;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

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
      assert (!out_of_reset || (push_ready == (count != COUNT_W'(DEPTH))));
    end
  end

  // Every stored entry is presented: the head is valid exactly when the queue is not empty
  always_comb begin
    if (rst_n) begin
      assert (pop_valid == (count != '0));
    end
  end

  // Watched entry leaves once, in its place and intact
  always_comb begin
    if (rst_n) begin
      assert (!watched_pop || (pop_data == watched_data));
      assert (!watching || (watched_ahead < count));
    end
  end

  // No RAM word is read and written in one cycle, which the register-file macro leaves undefined
  always_comb begin
    if (rst_n) begin
      assert (!(u_queue.ram_read && u_queue.ram_write
          && (u_queue.ram_read_index == u_queue.ram_write_index)));
    end
  end

  // Head held while stalled
  always_comb begin
    if (rst_n && pop_stalled_q) begin
      assert (pop_valid);
      assert (pop_data == pop_data_q);
    end
  end

  // Internal invariants that close the induction
  // A read is issued only with three head registers taken, so a word in flight has at least two
  // entries ahead of it in the first RAM stage and one in the second.
  logic [HEAD_INDEX_W-1:0] ahead_s1;
  logic [HEAD_INDEX_W-1:0] ahead_s2;
  logic [     COUNT_W-1:0] taken;
  logic [     COUNT_W-1:0] ram_count;
  logic [     COUNT_W-1:0] filled;
  logic [     COUNT_W-1:0] in_flight;
  logic [HEAD_INDEX_W-1:0] watched_slot;
  logic [     INDEX_W-1:0] watched_ram_index;
  logic [HEAD_INDEX_W-1:0] slot_ahead        [HEAD_DEPTH];

  assign ahead_s1 = u_queue.read_slot_s1 - u_queue.head_read_index;
  assign ahead_s2 = u_queue.read_slot_s2 - u_queue.head_read_index;
  assign taken = COUNT_W'(u_queue.head_taken);
  assign ram_count = COUNT_W'(u_queue.ram_count);
  assign in_flight = COUNT_W'(u_queue.read_valid_s1) + COUNT_W'(u_queue.read_valid_s2);
  assign watched_slot = u_queue.head_read_index + HEAD_INDEX_W'(watched_ahead);
  assign watched_ram_index = u_queue.ram_read_index + INDEX_W'(watched_ahead - taken);

  always_comb begin
    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      slot_ahead[slot] = HEAD_INDEX_W'(slot) - u_queue.head_read_index;
    end
  end

  always_comb begin
    filled = '0;
    for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
      filled = filled + COUNT_W'(u_queue.head_filled[slot]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (taken <= COUNT_W'(HEAD_DEPTH));
      assert (ram_count <= COUNT_W'(DEPTH));
      assert (SUM_W'(count) == SUM_W'(ram_count) + SUM_W'(taken));
      assert (taken == filled + in_flight);
      assert (HEAD_INDEX_W'(u_queue.head_take_index - u_queue.head_read_index) == HEAD_INDEX_W'(taken));
      assert (INDEX_W'(u_queue.ram_write_index - u_queue.ram_read_index) == INDEX_W'(ram_count));
      assert (u_queue.u_storage.read_valid_s1 == u_queue.read_valid_s1);
      assert ((ram_count == '0) || (taken >= COUNT_W'(HEAD_DEPTH - 1)));
      assert (!u_queue.read_valid_s1 || (ahead_s1 >= HEAD_INDEX_W'(2)));
      assert (!u_queue.read_valid_s2 || (ahead_s2 >= HEAD_INDEX_W'(1)));
      assert (!u_queue.read_valid_s1 || !u_queue.read_valid_s2
          || (u_queue.read_slot_s1 == u_queue.read_slot_s2 + 1'b1));
      assert (!u_queue.read_valid_s1 || !u_queue.head_filled[u_queue.read_slot_s1]);
      assert (!u_queue.read_valid_s2 || !u_queue.head_filled[u_queue.read_slot_s2]);
      assert (!u_queue.read_valid_s1 || (COUNT_W'(ahead_s1) < taken));
      assert (!u_queue.read_valid_s2 || (COUNT_W'(ahead_s2) < taken));
      for (int slot = 0; slot < HEAD_DEPTH; slot++) begin
        if (COUNT_W'(slot_ahead[slot]) >= taken) begin
          assert (!u_queue.head_filled[slot]);
        end
      end
    end

    // Locate the watched entry: head register, RAM output stages, then RAM
    if (rst_n && watching) begin
      if (watched_ahead < taken) begin
        if (u_queue.head_filled[watched_slot]) begin
          assert (u_queue.head_entries[watched_slot] == watched_data);
        end else if (u_queue.read_valid_s2 && (u_queue.read_slot_s2 == watched_slot)) begin
          assert (u_queue.u_storage.rdata == watched_data);
        end else begin
          assert (u_queue.read_valid_s1 && (u_queue.read_slot_s1 == watched_slot));
          assert (u_queue.u_storage.g_flops.read_data_s1 == watched_data);
        end
      end else begin
        assert (u_queue.u_storage.g_flops.memory[watched_ram_index] == watched_data);
      end
    end
  end

endmodule
