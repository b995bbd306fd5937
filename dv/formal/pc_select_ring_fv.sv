// Compressor sample ring proof

// Assert a property, or in the induction step assume it in the first cycle and assert it after
`ifdef INDUCTION_STEP
`define RING_CHECK(property) if (first_cycle) assume (property); else assert (property)
`else
`define RING_CHECK(property) assert (property)
`endif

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
  localparam int unsigned QUEUE_ADDR_W = $clog2(PC_OPTION_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(PC_OPTION_QUEUE_DEPTH + 1);
  localparam int unsigned TAG_W = 4;
  localparam int unsigned CLOSE_LATENCY = 4;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned AGE_W = 2;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned AUX_W = $bits(pc_close_t);
  localparam int unsigned ENTRY_W = $bits(pc_kind_e) + PC_IN_W + 1 + AUX_W;

  // A blocked sample waits for at most 16 samples of its block, or 15 and the trailer, and the
  // three items written before its option is pushed. The ring takes one more item in the cycle
  // of the push, and from then on reads its head in every cycle.
  localparam int unsigned RING_BOUND = PC_BLOCK_LEN + CLOSE_LATENCY;
  localparam int unsigned SHADOW_DEPTH = RING_BOUND + 1;

  // Every block in the queue or still being chosen has items in the ring
  localparam int unsigned OPEN_BLOCKS_MAX = PC_OPTION_QUEUE_DEPTH - 1;

  typedef struct packed {
    logic [PC_OPTION_W-1:0]    option;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      side_same;
  } option_t;

  typedef struct packed {
    logic    valid;
    logic    sample;
    logic    first;
    option_t option;
  } read_t;

  typedef struct packed {
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
  } shape_t;

  logic                              select_valid;
  pc_sel_item_t                      select_item;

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
  logic         [         TAG_W-1:0] flight;
  logic         [         TAG_W-1:0] write_tag;
  logic         [PC_BLOCK_LEN_W-1:0] block_length [    2**TAG_W];
  option_t                           block_option [    2**TAG_W];
  logic                              push;
  logic                              pop;
  option_t                           push_option;
  logic         [  RING_COUNT_W-1:0] held;
  logic         [   RING_ADDR_W-1:0] head;
  logic         [         TAG_W-1:0] head_tag;
  logic         [PC_BLOCK_POS_W-1:0] head_pos;
  logic                              head_sample;
  read_t                             read_in;
  read_t                             read_line    [READ_LATENCY];

  vhc_pc_select u_select (
      .clk                 (clk),
      .rst_n               (rst_n),
      .predict_select_valid(item_valid),
      .predict_select_item (item),
      .select_code_valid   (select_valid),
      .select_code_item    (select_item)
  );

`ifdef INDUCTION_STEP
  // Start anywhere out of reset with every property holding, then reset at any time
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (!first_cycle || rst_n);
  end
`else
  // Start in reset, then reset at any time
  logic reset_done = 1'b0;

  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end
`endif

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

  always_ff @(posedge clk) begin
    if (close_now) begin
      block_length[open_id] <= close_length;
    end
  end

  // Tag every ring entry with its kind, block and place, in a queue that starts at the head
  // A header or trailer carries the number of the next block to open.
  pc_kind_e [SHADOW_DEPTH-1:0]                     entry_kind;
  logic     [SHADOW_DEPTH-1:0][         TAG_W-1:0] entry_tag;
  logic     [SHADOW_DEPTH-1:0][PC_BLOCK_POS_W-1:0] entry_pos;
  logic     [RING_COUNT_W-1:0]                     write_place;

  assign write_tag   = (sample_in || !close_now) ? open_id : open_id + 1'b1;
  assign write_place = u_select.u_ring.ring_count - RING_COUNT_W'(u_select.u_ring.ring_read);

  always_ff @(posedge clk) begin
    if (u_select.u_ring.ring_read) begin
      entry_kind <= entry_kind >> $bits(pc_kind_e);
      entry_tag  <= entry_tag >> TAG_W;
      entry_pos  <= entry_pos >> PC_BLOCK_POS_W;
    end
    if (item_valid && write_place < RING_COUNT_W'(SHADOW_DEPTH)) begin
      entry_kind[write_place] <= item.kind;
      entry_tag[write_place]  <= write_tag;
      entry_pos[write_place]  <= sample_in ? block_fill : '0;
    end
  end

  // Record each block's option, and count blocks pushed and read out
  assign push = u_select.cost_ring_option_valid;
  assign push_option = '{
          option: u_select.cost_ring_option,
          block_short: u_select.cost_ring_block_short,
          short_len: u_select.cost_ring_short_len,
          side_same: u_select.cost_ring_side_same
      };
  assign flight = open_id - pushed;

  assign held = u_select.u_ring.ring_count;
  assign head = u_select.u_ring.ring_read_ptr;
  assign head_tag = entry_tag[0];
  assign head_pos = entry_pos[0];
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
      block_option[pushed] <= push_option;
    end
  end

  // Option leaves the choice with the length of its block
  always_comb begin
    if (rst_n && push) begin
      `RING_CHECK(flight != '0);
      `RING_CHECK(
          push_option.block_short == (block_length[pushed] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN)));
      `RING_CHECK(
          !push_option.block_short
          || (PC_BLOCK_LEN_W'(push_option.short_len) == block_length[pushed]));
    end
  end

  // Ring never overflows and never reads and writes one entry in a cycle
  always_comb begin
    if (rst_n) begin
      `RING_CHECK(held <= RING_COUNT_W'(RING_BOUND));
      `RING_CHECK(RING_ADDR_W'(u_select.u_ring.ring_write_ptr - head) == RING_ADDR_W'(held));
      `RING_CHECK(
          !(u_select.u_ring.ring_read && item_valid) || (u_select.u_ring.ring_write_ptr != head));
    end
  end

  // Option queue never overflows
  always_comb begin
    if (rst_n) begin
      `RING_CHECK(u_select.u_ring.queue_count <= QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH));
      `RING_CHECK(
          !push || pop || (u_select.u_ring.queue_count < QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH)));
      `RING_CHECK(flight <= TAG_W'(FLIGHT_DEPTH));
    end
  end

  // A sample is read only once its block's option is known
  always_comb begin
    if (rst_n && u_select.u_ring.sample_read) begin
      `RING_CHECK(TAG_W'(head_tag - popped) < TAG_W'(pushed - popped));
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
      `RING_CHECK(select_valid == read_line[READ_LATENCY-1].valid);
      if (select_valid && read_line[READ_LATENCY-1].sample) begin
        `RING_CHECK(select_item.block_first == read_line[READ_LATENCY-1].first);
        `RING_CHECK(select_item.option == read_line[READ_LATENCY-1].option.option);
        `RING_CHECK(select_item.block_short == read_line[READ_LATENCY-1].option.block_short);
        `RING_CHECK(select_item.short_len == read_line[READ_LATENCY-1].option.short_len);
        `RING_CHECK(select_item.block_side_same == read_line[READ_LATENCY-1].option.side_same);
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
      `RING_CHECK(select_valid);
      `RING_CHECK(select_item.kind == watched_item.kind);
      `RING_CHECK(select_item.word == watched_item.word);
      `RING_CHECK(
          select_item.side_same == (watched_item.kind == PC_KIND_SAMPLE && watched_item.side_same));
      `RING_CHECK(
          select_item.row_len
          == ((watched_item.kind == PC_KIND_HEADER) ? watched_item.row_len : '0));
      `RING_CHECK(
          select_item.close == ((watched_item.kind == PC_KIND_TRAILER) ? watched_item.close : '0));
    end
    if (rst_n && watching && !watched_read) begin
      `RING_CHECK(watched_ahead < held);
    end
  end

  // Internal invariants that close the induction
  // Weigh an entry by its kind and place in its block
  function automatic logic [WEIGHT_W-1:0] entry_weight(pc_kind_e kind,
                                                       logic [PC_BLOCK_POS_W-1:0] pos);
    if (kind == PC_KIND_TRAILER) begin
      return WEIGHT_W'(0);
    end else if (kind == PC_KIND_HEADER) begin
      return WEIGHT_W'(1);
    end else if (pos < PC_BLOCK_POS_W'(2)) begin
      return WEIGHT_W'(2) + WEIGHT_W'(pos);
    end
    return WEIGHT_W'(4);
  endfunction

  logic   [    WEIGHT_W-1:0] tail_weight;
  logic   [ CLOSE_LATENCY:1] close_stage;
  shape_t                    stage_shape   [CLOSE_LATENCY:1];
  logic   [       TAG_W-1:0] stage_tag     [CLOSE_LATENCY:1];
  logic   [     STAGE_W-1:0] flight_age    [   FLIGHT_DEPTH];
  logic   [       TAG_W-1:0] stage_count;
  logic   [     ENTRY_W-1:0] watched_entry;
  logic   [ RING_ADDR_W-1:0] watched_slot;
  logic   [QUEUE_ADDR_W-1:0] queue_fill;

  always_comb begin
    if (!view_open) begin
      tail_weight = entry_weight(PC_KIND_TRAILER, '0);
    end else if (block_fill == '0) begin
      tail_weight = entry_weight(PC_KIND_HEADER, '0);
    end else begin
      tail_weight = entry_weight(PC_KIND_SAMPLE, block_fill - 1'b1);
    end
  end

  // Name the closes in the choice pipeline, youngest in stage 1
  assign close_stage = {
    u_select.u_cost.close_s4,
    u_select.u_cost.close_s3,
    u_select.u_cost.close_s2,
    u_select.u_cost.close_s1
  };
  assign stage_shape[1] = '{
          block_short: u_select.u_cost.close_info_s1.block_short,
          short_len: u_select.u_cost.close_info_s1.short_len
      };
  assign stage_shape[2] = '{
          block_short: u_select.u_cost.close_info_s2.block_short,
          short_len: u_select.u_cost.close_info_s2.short_len
      };
  assign stage_shape[3] = '{
          block_short: u_select.u_cost.block_info_s3.block_short,
          short_len: u_select.u_cost.block_info_s3.short_len
      };
  assign stage_shape[4] = '{
          block_short: u_select.u_cost.block_info_s4.block_short,
          short_len: u_select.u_cost.block_info_s4.short_len
      };

  // Number each close by its block, and age the blocks in flight from the oldest
  always_comb begin
    stage_count   = '0;
    flight_age[0] = '0;
    flight_age[1] = '0;
    for (int stage = CLOSE_LATENCY; stage >= 1; stage--) begin
      stage_tag[stage] = pushed + stage_count;
      if (close_stage[stage]) begin
        if (stage_count == '0) begin
          flight_age[0] = STAGE_W'(stage);
        end else begin
          flight_age[1] = STAGE_W'(stage);
        end
        stage_count = stage_count + 1'b1;
      end
    end
  end

  // Build the watched item as the ring stores it
  always_comb begin
    watched_entry = '0;
    watched_entry[ENTRY_W-1-:$bits(pc_kind_e)] = watched_item.kind;
    watched_entry[AUX_W+1+:PC_IN_W] = watched_item.word;
    watched_entry[AUX_W] = watched_item.kind == PC_KIND_SAMPLE && watched_item.side_same;
    if (watched_item.kind == PC_KIND_HEADER) begin
      watched_entry[AUX_W-1:0] = AUX_W'(watched_item.row_len);
    end else if (watched_item.kind == PC_KIND_TRAILER) begin
      watched_entry[AUX_W-1:0] = watched_item.close;
    end
  end

  assign watched_slot = head + RING_ADDR_W'(watched_ahead);
  assign queue_fill   = u_select.u_ring.queue_write_ptr - u_select.u_ring.queue_read_ptr;

  // Input side and choice pipeline
  always_comb begin
    if (rst_n) begin
      `RING_CHECK(view_open || block_fill == '0);
      `RING_CHECK(u_select.u_cost.block_open == (block_fill != '0));
      `RING_CHECK(u_select.u_cost.block_fill == block_fill);
      `RING_CHECK(flight == stage_count);
      for (int stage = 1; stage <= CLOSE_LATENCY; stage++) begin
        if (close_stage[stage]) begin
          `RING_CHECK(block_fill < PC_BLOCK_POS_W'(stage));
          `RING_CHECK(
              stage_shape[stage].block_short
              == (block_length[stage_tag[stage]] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN)));
          `RING_CHECK(
              stage_shape[stage].short_len
              == (stage_shape[stage].block_short ? PC_SHORT_LEN_W'(block_length[stage_tag[stage]]) : '0));
        end
        if (stage < CLOSE_LATENCY) begin
          `RING_CHECK(!close_stage[stage] || !close_stage[stage+1]);
        end
      end
      `RING_CHECK(!close_stage[1] || !close_stage[3] || !view_open);
    end
  end

  // Blocks closed, queued and read out
  always_comb begin
    if (rst_n) begin
      `RING_CHECK(TAG_W'(u_select.u_ring.queue_count) == pushed - popped);
      `RING_CHECK(queue_fill == QUEUE_ADDR_W'(u_select.u_ring.queue_count));
      `RING_CHECK(open_id - popped <= TAG_W'(OPEN_BLOCKS_MAX));
      `RING_CHECK(pushed - popped <= open_id - popped);
      for (int index = 0; index < OPEN_BLOCKS_MAX; index++) begin
        if (TAG_W'(index) < open_id - popped) begin
          `RING_CHECK(block_length[popped+TAG_W'(index)] != '0);
          `RING_CHECK(block_length[popped+TAG_W'(index)] <= PC_BLOCK_LEN_W'(PC_BLOCK_LEN));
        end
        if (TAG_W'(index) < pushed - popped) begin
          `RING_CHECK(
              block_option[popped+TAG_W'(index)].block_short
              == (block_length[popped+TAG_W'(index)] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN)));
          `RING_CHECK(
              block_option[popped+TAG_W'(index)].short_len
              == (block_option[popped+TAG_W'(index)].block_short
              ? PC_SHORT_LEN_W'(block_length[popped+TAG_W'(index)]) : '0));
          `RING_CHECK(
              u_select.u_ring.queue_entries[u_select.u_ring.queue_read_ptr+QUEUE_ADDR_W'(index)]
              == block_option[popped+TAG_W'(index)]);
        end
      end
    end
  end

  // Ring head and empty ring
  always_comb begin
    if (rst_n && held == '0) begin
      `RING_CHECK(block_fill == '0);
      `RING_CHECK(popped == open_id);
      `RING_CHECK(u_select.u_ring.read_fill == '0);
    end
    if (rst_n && held != '0) begin
      `RING_CHECK(head_tag == popped);
      if (entry_kind[0] == PC_KIND_SAMPLE) begin
        `RING_CHECK(u_select.u_ring.read_fill == head_pos);
        `RING_CHECK(head_pos == '0 || u_select.u_ring.queue_count != '0);
      end else begin
        `RING_CHECK(u_select.u_ring.read_fill == '0);
      end
    end
  end

  // Every entry in the ring from the head, and each with the one after it
  for (genvar place = 0; place < SHADOW_DEPTH; place++) begin : g_place
    logic [RING_COUNT_W-1:0] behind_tail;
    logic                    used;
    logic                    last;
    logic                    next_used;
    logic [       TAG_W-1:0] closed_ago;
    logic                    sample;
    logic [    WEIGHT_W-1:0] weight;
    logic                    block_end;
    logic [PC_BLOCK_LEN_W:0] block_rest;
    logic [ RING_ADDR_W-1:0] slot;

    assign used = RING_COUNT_W'(place) < held;
    assign last = RING_COUNT_W'(place + 1) == held;
    assign next_used = used && !last;
    assign behind_tail = held - RING_COUNT_W'(place);
    assign closed_ago = open_id - entry_tag[place];
    assign sample = entry_kind[place] == PC_KIND_SAMPLE;
    assign weight = entry_weight(entry_kind[place], entry_pos[place]);
    assign slot = head + RING_ADDR_W'(place);
    assign block_rest = (PC_BLOCK_LEN_W + 1)'(block_length[entry_tag[place]])
        - (PC_BLOCK_LEN_W + 1)'(entry_pos[place])
        + (PC_BLOCK_LEN_W + 1)'(block_length[entry_tag[place]] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN));

    if (place + 1 < SHADOW_DEPTH) begin : g_next
      assign block_end = !next_used || entry_kind[place+1] != PC_KIND_SAMPLE
          || entry_tag[place+1] != entry_tag[place];
    end else begin : g_end
      assign block_end = 1'b1;
    end

    always_comb begin
      if (rst_n && used) begin
        `RING_CHECK(entry_kind[place] inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});
        `RING_CHECK(u_select.u_ring.ring_sample_flags[slot] == sample);
        `RING_CHECK(sample || entry_pos[place] == '0);

        // Count three entries for every block closed from here to the tail, less the weights
        // of this entry and the tail. At the head this bounds the blocks in the option queue.
        `RING_CHECK(
            WEIGHT_W'(3) * WEIGHT_W'(closed_ago) + tail_weight + WEIGHT_W'(place) + 1'b1
            <= WEIGHT_W'(held) + weight);

        // Samples of the open block run to the tail
        if (sample && closed_ago == '0) begin
          `RING_CHECK(behind_tail == RING_COUNT_W'(block_fill) - RING_COUNT_W'(entry_pos[place]));
        end

        // Samples of a closed block end at its length
        if (sample && closed_ago != '0) begin
          `RING_CHECK(PC_BLOCK_LEN_W'(entry_pos[place]) < block_length[entry_tag[place]]);
          `RING_CHECK(
              block_end
              == (PC_BLOCK_LEN_W'(entry_pos[place]) + 1'b1 == block_length[entry_tag[place]]));
        end

        // Samples of a block in flight have at most its age in entries behind them
        if (sample && closed_ago != '0 && closed_ago <= flight) begin
          `RING_CHECK(
              behind_tail + 1'b1
              <= RING_COUNT_W'(block_rest) + RING_COUNT_W'(flight_age[flight-closed_ago]));
        end
      end

      // Tail follows the open view and block
      if (rst_n && last) begin
        if (sample) begin
          `RING_CHECK(view_open);
          if (entry_pos[place] == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1)) begin
            `RING_CHECK(open_id == entry_tag[place] + 1'b1);
            `RING_CHECK(block_fill == '0);
          end else begin
            `RING_CHECK(open_id == entry_tag[place]);
            `RING_CHECK(block_fill == entry_pos[place] + 1'b1);
          end
        end else begin
          `RING_CHECK(view_open == (entry_kind[place] == PC_KIND_HEADER));
          `RING_CHECK(open_id == entry_tag[place]);
          `RING_CHECK(block_fill == '0);
        end
      end
    end

    // Kinds, blocks and places follow view order
    if (place + 1 < SHADOW_DEPTH) begin : g_link
      always_comb begin
        if (rst_n && next_used) begin
          if (entry_kind[place+1] == PC_KIND_HEADER) begin
            `RING_CHECK(entry_kind[place] == PC_KIND_TRAILER);
            `RING_CHECK(entry_tag[place+1] == entry_tag[place]);
          end else if (entry_kind[place+1] == PC_KIND_TRAILER) begin
            `RING_CHECK(entry_kind[place] != PC_KIND_TRAILER);
            `RING_CHECK(entry_tag[place+1] == entry_tag[place] + TAG_W'(sample));
          end else begin
            `RING_CHECK(entry_kind[place] != PC_KIND_TRAILER);
            if (sample) begin
              `RING_CHECK(entry_pos[place+1] == entry_pos[place] + 1'b1);
              `RING_CHECK(
                  entry_tag[place+1] == entry_tag[place]
                  + TAG_W'(entry_pos[place] == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1)));
            end else begin
              `RING_CHECK(entry_pos[place+1] == '0);
              `RING_CHECK(entry_tag[place+1] == entry_tag[place]);
            end
          end
        end
      end
    end
  end

  // Read pipeline and the watched item on its way
  always_comb begin
    if (rst_n) begin
      `RING_CHECK(u_select.u_ring.read_valid_s1 == read_line[0].valid);
      `RING_CHECK(u_select.u_ring.read_valid_s2 == read_line[1].valid);
      `RING_CHECK(u_select.u_ring.u_ring.read_valid_s1 == read_line[0].valid);
      if (read_line[0].valid) begin
        `RING_CHECK(u_select.u_ring.read_first_s1 == read_line[0].first);
        `RING_CHECK(u_select.u_ring.read_option_s1 == read_line[0].option);
      end
      if (read_line[1].valid) begin
        `RING_CHECK(u_select.u_ring.read_first_s2 == read_line[1].first);
        `RING_CHECK(u_select.u_ring.read_option_s2 == read_line[1].option);
      end
    end
    if (rst_n && watching && !watched_read) begin
      `RING_CHECK(u_select.u_ring.u_ring.g_flops.memory[watched_slot] == watched_entry);
    end
    if (rst_n && watching && watched_read) begin
      `RING_CHECK(watched_age != '0);
      if (watched_age == AGE_W'(1)) begin
        `RING_CHECK(read_line[0].valid);
        `RING_CHECK(u_select.u_ring.u_ring.g_flops.read_data_s1 == watched_entry);
      end
      if (watched_age == AGE_W'(2)) begin
        `RING_CHECK(read_line[1].valid);
        `RING_CHECK(u_select.u_ring.u_ring.rdata == watched_entry);
      end
    end
  end

endmodule

`undef RING_CHECK
