// Compressor sample ring proof

module pc_select_ring_fv
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free items from the predictor, in view order, with any gaps
    input logic           item_valid,
    input pc_resid_item_t item,

    // Choice of the watched entry
    input logic watch_pick
);

  localparam int unsigned RING_ADDR_W = $clog2(PC_RING_DEPTH);
  localparam int unsigned RING_COUNT_W = $clog2(PC_RING_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(PC_OPTION_QUEUE_DEPTH + 1);
  localparam int unsigned TAG_W = 4;
  localparam int unsigned CLOSE_LATENCY = 4;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned AGE_W = 2;

  // A blocked sample waits for at most 16 samples of its block, or 15 and the trailer, and the
  // four items written while its option is chosen, so the ring holds at most 21 entries
  localparam int unsigned RING_BOUND = PC_BLOCK_LEN + CLOSE_LATENCY + 1;

  typedef struct packed {
    logic [PC_OPTION_W-1:0]    option;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      side_same;
  } option_t;

  typedef struct packed {
    logic         valid;
    logic sample;
    logic         first;
    option_t      option;
  } read_t;

  logic                              select_valid;
  pc_sel_item_t                      select_item;

  logic                              reset_done = 1'b0;
  logic                              header_in;
  logic                              sample_in;
  logic                              trailer_in;
  logic                              view_open;
  logic         [PC_BLOCK_POS_W-1:0] block_fill;
  logic                              close_now;
  logic         [PC_BLOCK_LEN_W-1:0] close_length;
  logic         [         TAG_W-1:0] open_id;
  logic         [         TAG_W-1:0] pushed;
  logic         [         TAG_W-1:0] popped;
  logic         [         TAG_W-1:0] write_tag;
  logic         [         TAG_W-1:0] entry_tag         [PC_RING_DEPTH];
  logic         [PC_BLOCK_POS_W-1:0] entry_pos         [PC_RING_DEPTH];
  logic         [PC_BLOCK_LEN_W-1:0] block_length      [     2**TAG_W];
  option_t                           block_option      [     2**TAG_W];
  logic         [PC_BLOCK_LEN_W-1:0] flight_length     [ FLIGHT_DEPTH];
  logic         [               1:0] flight_count;
  logic                              push;
  logic                              pop;
  option_t                           push_option;
  logic         [  RING_COUNT_W-1:0] held;
  logic         [   RING_ADDR_W-1:0] head;
  logic         [         TAG_W-1:0] head_tag;
  logic         [PC_BLOCK_POS_W-1:0] head_pos;
  logic                              head_sample;
  read_t                             read_in;
  read_t                             read_line         [ READ_LATENCY];

  vhc_pc_select u_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .predict_select_valid(item_valid),
      .predict_select_item (item),
      .select_code_valid   (select_valid),
      .select_code_item    (select_item)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Keep items in view order, with each sample at its place in the block
  assign header_in  = item_valid && item.kind == PC_KIND_HEADER;
  assign sample_in  = item_valid && item.kind == PC_KIND_SAMPLE;
  assign trailer_in = item_valid && item.kind == PC_KIND_TRAILER;

  always_comb begin
    if (item_valid) begin
      assume (item.kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});
      assume ((item.kind == PC_KIND_HEADER) == !view_open);
    end
    if (sample_in) begin
      assume (item.block_pos == block_fill);
    end
  end

  // Follow the open view and block
  assign close_now = (sample_in && block_fill == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1))
      || (trailer_in && block_fill != '0);
  assign close_length = sample_in ? PC_BLOCK_LEN_W'(PC_BLOCK_LEN) : PC_BLOCK_LEN_W'(block_fill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_open  <= 1'b0;
      block_fill <= '0;
      open_id    <= '0;
    end else begin
      if (header_in || trailer_in) begin
        view_open <= header_in;
      end
      if (trailer_in) begin
        block_fill <= '0;
      end else if (sample_in) begin
        block_fill <= block_fill + 1'b1;
      end
      if (close_now) begin
        open_id <= open_id + 1'b1;
      end
    end
  end

  // Tag every ring entry with its block and place
  // A header or trailer carries the number of the next block to open.
  assign write_tag = (sample_in || !close_now) ? open_id : open_id + 1'b1;

  always_ff @(posedge clk) begin
    if (item_valid) begin
      entry_tag[u_select.u_ring.ring_write_ptr] <= write_tag;
      entry_pos[u_select.u_ring.ring_write_ptr] <= sample_in ? block_fill : '0;
    end
  end

  assign push = u_select.cost_ring_option_valid;
  assign push_option = '{
          option: u_select.cost_ring_option,
          block_short: u_select.cost_ring_block_short,
          short_len: u_select.cost_ring_short_len,
          side_same: u_select.cost_ring_side_same
      };

  // Queue the lengths of the blocks waiting for their options
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_count <= '0;
    end else begin
      flight_count <= flight_count + 2'(close_now) - 2'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      flight_length[0] <= flight_length[1];
    end
    if (close_now) begin
      if (2'(flight_count) - 2'(push) == 2'd0) begin
        flight_length[0] <= close_length;
      end else begin
        flight_length[1] <= close_length;
      end
    end
  end

  // Record each block's option, and count blocks pushed and read out
  assign held = u_select.u_ring.ring_count;
  assign head = u_select.u_ring.ring_read_ptr;
  assign head_tag = entry_tag[head];
  assign head_pos = entry_pos[head];
  assign head_sample = u_select.u_ring.ring_sample_flags[head];
  assign pop = u_select.u_ring.sample_read
      && (PC_BLOCK_LEN_W'(head_pos) + 1'b1 == block_length[head_tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed + TAG_W'(push);
      popped <= popped + TAG_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      block_length[pushed] <= flight_length[0];
      block_option[pushed] <= push_option;
    end
  end

  // Option leaves the choice with the length of its block
  always_comb begin
    if (rst_n && push) begin
      assert (flight_count != '0);
      assert (push_option.block_short == (flight_length[0] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN)));
      assert (!push_option.block_short
          || (PC_BLOCK_LEN_W'(push_option.short_len) == flight_length[0]));
    end
  end

  // Ring never overflows and never reads and writes one entry in a cycle
  always_comb begin
    if (rst_n) begin
      assert (held <= RING_COUNT_W'(RING_BOUND));
      assert (RING_ADDR_W'(u_select.u_ring.ring_write_ptr - head) == RING_ADDR_W'(held));
      assert (!(u_select.u_ring.ring_read && item_valid)
          || (u_select.u_ring.ring_write_ptr != head));
    end
  end

  // Option queue never overflows
  always_comb begin
    if (rst_n) begin
      assert (u_select.u_ring.queue_count <= QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH));
      assert (!push || pop || (u_select.u_ring.queue_count < QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH)));
      assert (flight_count <= 2'(FLIGHT_DEPTH));
    end
  end

  // A sample is read only once its block's option is known
  always_comb begin
    if (rst_n && u_select.u_ring.sample_read) begin
      assert (TAG_W'(head_tag - popped) < TAG_W'(pushed - popped));
    end
  end

  // Carry each read to the output with its block's option
  always_comb begin
    read_in = '0;
    if (u_select.u_ring.ring_read) begin
      read_in.valid  = 1'b1;
      read_in.sample = head_sample;
      read_in.first  = head_sample && head_pos == '0;
      read_in.option = head_sample ? block_option[head_tag] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        read_line[stage].valid <= 1'b0;
      end
    end else begin
      read_line[0] <= read_in;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        read_line[stage] <= read_line[stage-1];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (select_valid == read_line[READ_LATENCY-1].valid);
      if (select_valid && read_line[READ_LATENCY-1].sample) begin
        assert (select_item.block_first == read_line[READ_LATENCY-1].first);
        assert (select_item.option == read_line[READ_LATENCY-1].option.option);
        assert (select_item.block_short == read_line[READ_LATENCY-1].option.block_short);
        assert (select_item.short_len == read_line[READ_LATENCY-1].option.short_len);
        assert (select_item.block_side_same == read_line[READ_LATENCY-1].option.side_same);
      end
    end
  end

  // Watch one item from the ring write to the output
  logic                              watching;
  logic                              watched_left;
  logic                              watched_read;
  logic           [       AGE_W-1:0] watched_age;
  logic           [RING_COUNT_W-1:0] watched_ahead;
  pc_resid_item_t                    watched_item;
  logic                              watch_start;

  assign watch_start = !watching && !watched_left && watch_pick && item_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching     <= 1'b0;
      watched_left <= 1'b0;
      watched_read <= 1'b0;
      watched_age  <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched_read  <= 1'b0;
      watched_item  <= item;
      watched_ahead <= held - RING_COUNT_W'(u_select.u_ring.ring_read);
    end else if (watching && !watched_read) begin
      if (u_select.u_ring.ring_read) begin
        if (watched_ahead == '0) begin
          watched_read <= 1'b1;
          watched_age  <= AGE_W'(1);
        end else begin
          watched_ahead <= watched_ahead - 1'b1;
        end
      end
    end else if (watching) begin
      if (watched_age == AGE_W'(READ_LATENCY)) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_age <= watched_age + 1'b1;
      end
    end
  end

  // Watched item leaves intact, in its place
  always_comb begin
    if (rst_n && watching && watched_read && watched_age == AGE_W'(READ_LATENCY)) begin
      assert (select_valid);
      assert (select_item.kind == watched_item.kind);
      assert (select_item.word == watched_item.word);
      assert (select_item.side_same == (watched_item.kind == PC_KIND_SAMPLE && watched_item.side_same));
      assert (select_item.row_len
          == ((watched_item.kind == PC_KIND_HEADER) ? watched_item.row_len : '0));
      assert (select_item.close == ((watched_item.kind == PC_KIND_TRAILER) ? watched_item.close : '0));
    end
    if (rst_n && watching && !watched_read) begin
      assert (watched_ahead < held);
    end
  end

endmodule
