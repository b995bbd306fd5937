// Sample ring proof checker

module vhc_pc_select_ring_proof_chk
  import vhc_pc_pkg::*;
#(
    parameter int unsigned RING_ADDR_W   = 5,
    parameter int unsigned RING_COUNT_W  = 6,
    parameter int unsigned QUEUE_COUNT_W = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                predict_select_valid,
    // Force RAW plays no part in the ring
    // verilator lint_off UNUSEDSIGNAL
    input pc_resid_item_t                      predict_select_item,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                cost_ring_option_valid,
    input logic           [   PC_OPTION_W-1:0] cost_ring_option,
    input logic                                cost_ring_block_short,
    input logic           [PC_SHORT_LEN_W-1:0] cost_ring_short_len,
    input logic                                cost_ring_side_same,
    input logic                                select_code_valid,
    input pc_sel_item_t                        select_code_item,
    input logic           [   RING_ADDR_W-1:0] ring_write_ptr,
    input logic           [   RING_ADDR_W-1:0] ring_read_ptr,
    input logic           [2**RING_ADDR_W-1:0] ring_sample_flags,
    input logic           [  RING_COUNT_W-1:0] ring_count,
    input logic                                ring_read,
    input logic                                sample_read,
    input logic                                ring_head_sample,
    input logic           [PC_SHORT_LEN_W-1:0] read_fill,
    input logic           [ QUEUE_COUNT_W-1:0] queue_count,
    input logic                                queue_pop
);

  localparam int unsigned TAG_W = 4;
  localparam int unsigned SPAN_W = RING_COUNT_W;
  localparam int unsigned FLIGHT_DEPTH = 2;
  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned FLIGHT_INDEX_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned WEIGHT_W = 8;

  // A blocked sample waits for at most 16 samples of its block, or 15 and the trailer, and the
  // three items written before its option is pushed. The ring takes one more item in the cycle
  // of the push, and from then on reads its head in every cycle.
  localparam int unsigned CLOSE_LATENCY = 4;
  localparam int unsigned RING_BOUND = PC_BLOCK_LEN + CLOSE_LATENCY;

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
    logic    tracked;
    option_t option;
  } read_t;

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

  logic                           header_in;
  logic                           sample_in;
  logic                           trailer_in;
  logic                           view_open;
  logic      [PC_BLOCK_POS_W-1:0] block_fill;
  logic                           close_now;
  logic      [PC_BLOCK_LEN_W-1:0] close_length;
  logic      [         TAG_W-1:0] open_id;
  logic      [         TAG_W-1:0] pushed;
  logic      [         TAG_W-1:0] popped;
  logic      [         TAG_W-1:0] write_tag;
  pc_kind_e                       entry_kind        [2**RING_ADDR_W];
  logic      [         TAG_W-1:0] entry_tag         [2**RING_ADDR_W];
  logic      [PC_BLOCK_POS_W-1:0] entry_pos         [2**RING_ADDR_W];
  logic      [PC_BLOCK_LEN_W-1:0] block_length      [      2**TAG_W];
  option_t                        block_option      [      2**TAG_W];
  logic      [        SPAN_W-1:0] flight_span       [  FLIGHT_DEPTH];
  logic      [PC_BLOCK_LEN_W-1:0] flight_length     [  FLIGHT_DEPTH];
  logic      [         AGE_W-1:0] flight_age        [  FLIGHT_DEPTH];
  logic      [PC_BLOCK_LEN_W-1:0] closed_length     [      2**TAG_W];
  logic      [      WEIGHT_W-1:0] tail_weight;
  logic      [               1:0] flight_count;
  logic      [        SPAN_W-1:0] unknown_span;
  option_t                        push_option;
  logic                           pop;
  logic                           blocked;
  logic      [         TAG_W-1:0] head_tag;
  logic      [PC_BLOCK_POS_W-1:0] head_pos;
  logic      [       TOTAL_W-1:0] written_total;
  logic      [       TOTAL_W-1:0] read_total;
  logic                           tracking;
  logic      [       TOTAL_W-1:0] tracked_sequence;
  pc_kind_e                       tracked_kind;
  logic      [       PC_IN_W-1:0] tracked_word;
  logic                           tracked_side_same;
  logic      [  PC_ROW_LEN_W-1:0] tracked_row_len;
  pc_close_t                      tracked_close;
  logic                           tracked_read;
  read_t                          read_in;
  read_t                          read_line         [  READ_LATENCY];
  read_t                          read_out;

  assign header_in = predict_select_valid && predict_select_item.kind == PC_KIND_HEADER;
  assign sample_in = predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE;
  assign trailer_in = predict_select_valid && predict_select_item.kind == PC_KIND_TRAILER;

  // Follow the open view and block
  assign close_now = (sample_in && block_fill == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1))
      || (trailer_in && block_fill != '0);
  assign close_length = sample_in ? PC_BLOCK_LEN_W'(PC_BLOCK_LEN) : PC_BLOCK_LEN_W'(block_fill);

  always_ff @(posedge clk or negedge rst_n) begin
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
    if (predict_select_valid) begin
      entry_kind[ring_write_ptr] <= predict_select_item.kind;
      entry_tag[ring_write_ptr]  <= write_tag;
      entry_pos[ring_write_ptr]  <= sample_in ? block_fill : '0;
    end
  end

  // Count the entries from the first sample of each block still waiting for its option
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_count <= '0;
    end else begin
      flight_count <= flight_count + 2'(close_now) - 2'(cost_ring_option_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < FLIGHT_DEPTH; index++) begin
      flight_span[index] <= flight_span[index] + SPAN_W'(predict_select_valid);
    end
    if (cost_ring_option_valid) begin
      flight_span[0]   <= flight_span[1] + SPAN_W'(predict_select_valid);
      flight_length[0] <= flight_length[1];
    end
    if (close_now) begin
      if (flight_count - 2'(cost_ring_option_valid) == 2'd0) begin
        flight_span[0]   <= SPAN_W'(block_fill) + 1'b1;
        flight_length[0] <= close_length;
      end else begin
        flight_span[1]   <= SPAN_W'(block_fill) + 1'b1;
        flight_length[1] <= close_length;
      end
    end
  end

  assign unknown_span = (flight_count != '0) ? flight_span[0] : SPAN_W'(block_fill);

  // Age the blocks waiting for their options in cycles since their close, and keep each
  // block's length from its close
  always_ff @(posedge clk) begin
    for (int index = 0; index < FLIGHT_DEPTH; index++) begin
      flight_age[index] <= flight_age[index] + 1'b1;
    end
    if (cost_ring_option_valid) begin
      flight_age[0] <= flight_age[1] + 1'b1;
    end
    if (close_now) begin
      if (flight_count - 2'(cost_ring_option_valid) == 2'd0) begin
        flight_age[0] <= AGE_W'(1);
      end else begin
        flight_age[1] <= AGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      closed_length[open_id] <= close_length;
    end
  end

  // Record each block's option, and count blocks pushed and read out
  assign push_option = '{
          option: cost_ring_option,
          block_short: cost_ring_block_short,
          short_len: cost_ring_short_len,
          side_same: cost_ring_side_same
      };
  assign head_tag = entry_tag[ring_read_ptr];
  assign head_pos = entry_pos[ring_read_ptr];
  assign pop = sample_read && (PC_BLOCK_LEN_W'(head_pos) + 1'b1 == block_length[head_tag]);
  assign blocked = ring_count != '0 && !ring_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed + TAG_W'(cost_ring_option_valid);
      popped <= popped + TAG_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cost_ring_option_valid) begin
      block_length[pushed] <= flight_length[0];
      block_option[pushed] <= push_option;
    end
  end

  // Follow one entry at a time from the ring write to the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_total <= '0;
      read_total    <= '0;
    end else begin
      written_total <= written_total + TOTAL_W'(predict_select_valid);
      read_total    <= read_total + TOTAL_W'(ring_read);
    end
  end

  assign tracked_read = tracking && ring_read && (read_total == tracked_sequence);

  // Release the tracked entry at the output, so that its copy stays until it is checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (select_code_valid && read_out.tracked) begin
      tracking <= 1'b0;
    end else if (predict_select_valid && !tracking) begin
      tracking <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (predict_select_valid && !tracking) begin
      tracked_sequence  <= written_total;
      tracked_kind      <= predict_select_item.kind;
      tracked_word      <= predict_select_item.word;
      tracked_side_same <= sample_in && predict_select_item.side_same;
      tracked_row_len   <= header_in ? predict_select_item.row_len : '0;
      tracked_close     <= trailer_in ? predict_select_item.close : '0;
    end
  end

  // Carry each read to the output with its block's option
  always_comb begin
    read_in = '0;
    if (ring_read) begin
      read_in.valid   = 1'b1;
      read_in.sample  = ring_head_sample;
      read_in.first   = ring_head_sample && head_pos == '0;
      read_in.tracked = tracked_read;
      read_in.option  = ring_head_sample ? block_option[head_tag] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        read_line[stage] <= '0;
      end
    end else begin
      read_line[0] <= read_in;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        read_line[stage] <= read_line[stage-1];
      end
    end
  end

  assign read_out = read_line[READ_LATENCY-1];

  // Items arrive in view order, each sample at its place in the block
  view_order :
  assert property (@(posedge clk) disable iff (checks_off)
      predict_select_valid |-> (predict_select_item.kind == PC_KIND_HEADER) == !view_open);

  sample_place :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_in |-> predict_select_item.block_pos == block_fill);

  // Ring never overflows and never reads and writes one entry in a cycle
  ring_within_bound :
  assert property (@(posedge clk) disable iff (checks_off) ring_count <= RING_COUNT_W'(RING_BOUND));

  ring_slot_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_read && predict_select_valid |-> ring_write_ptr != ring_read_ptr);

  // A blocked head is the first sample of the oldest block without an option
  blocked_holds_unknown_only :
  assert property (@(posedge clk) disable iff (checks_off)
      blocked |-> ring_head_sample && queue_count == '0 && ring_count == unknown_span);

  // Option queue never overflows and follows the blocks in order
  queue_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      queue_count <= QUEUE_COUNT_W'(PC_OPTION_QUEUE_DEPTH));

  queue_counts_blocks :
  assert property (@(posedge clk) disable iff (checks_off) queue_count == pushed - popped);

  queue_pop_at_block_end :
  assert property (@(posedge clk) disable iff (checks_off) queue_pop == pop);

  options_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      flight_count <= 2'(FLIGHT_DEPTH) && TAG_W'(flight_count) == open_id - pushed);

  option_block_length :
  assert property (@(posedge clk) disable iff (checks_off)
      cost_ring_option_valid |-> flight_count != '0
      && cost_ring_block_short == (flight_length[0] != PC_BLOCK_LEN_W'(PC_BLOCK_LEN))
      && (!cost_ring_block_short || PC_BLOCK_LEN_W'(cost_ring_short_len) == flight_length[0]));

  // Head entry belongs to the oldest block not yet read out
  head_block_oldest :
  assert property (@(posedge clk) disable iff (checks_off) ring_count != '0 |-> head_tag == popped);

  head_sample_place :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_count != '0 && ring_head_sample |-> head_pos == read_fill);

  // A sample is read only once its block's option is known
  sample_after_option :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_read |-> head_tag - popped < pushed - popped);

  // Every sample leaves with its own block's option
  output_after_read :
  assert property (@(posedge clk) disable iff (checks_off) select_code_valid == read_out.valid);

  sample_option :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid && read_out.sample |-> select_code_item.block_first == read_out.first
      && select_code_item.option == read_out.option.option
      && select_code_item.block_short == read_out.option.block_short
      && select_code_item.short_len == read_out.option.short_len
      && select_code_item.block_side_same == read_out.option.side_same);

  // Tracked entry leaves intact, in its place
  tracked_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      select_code_valid && read_out.tracked |-> select_code_item.kind == tracked_kind
      && select_code_item.word == tracked_word && select_code_item.side_same == tracked_side_same
      && select_code_item.row_len == tracked_row_len && select_code_item.close == tracked_close);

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

  always_comb begin
    if (!view_open) begin
      tail_weight = entry_weight(PC_KIND_TRAILER, '0);
    end else if (block_fill == '0) begin
      tail_weight = entry_weight(PC_KIND_HEADER, '0);
    end else begin
      tail_weight = entry_weight(PC_KIND_SAMPLE, block_fill - 1'b1);
    end
  end

  // The queue holds no more blocks than the ring holds entries for
  open_blocks_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      open_id - popped <= TAG_W'(OPEN_BLOCKS_MAX));

  // An empty ring has no open block and nothing half read
  empty_ring_settled :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_count == '0 |-> block_fill == '0 && popped == open_id && read_fill == '0);

  // A head past the first sample of its block has its option queued
  head_inside_block_queued :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_count != '0 && ring_head_sample && head_pos != '0 |-> queue_count != '0);

  head_other_between_blocks :
  assert property (@(posedge clk) disable iff (checks_off)
      ring_count != '0 && !ring_head_sample |-> read_fill == '0);

  // Every entry in the ring, and each with the one after it
  for (genvar slot = 0; slot < 2 ** RING_ADDR_W; slot++) begin : g_slot
    localparam logic [RING_ADDR_W-1:0] NEXT = RING_ADDR_W'(slot + 1);

    logic [   RING_ADDR_W-1:0] offset;
    logic [  RING_COUNT_W-1:0] behind_tail;
    logic                      used;
    logic                      last;
    logic                      next_used;
    logic [         TAG_W-1:0] closed_ago;
    logic                      sample;
    logic [      WEIGHT_W-1:0] weight;
    logic                      block_end;
    logic [  PC_BLOCK_LEN_W:0] block_rest;
    logic [FLIGHT_INDEX_W-1:0] flight_index;
    logic [PC_BLOCK_LEN_W-1:0] length;

    assign offset = RING_ADDR_W'(slot) - ring_read_ptr;
    assign used = RING_COUNT_W'(offset) < ring_count;
    assign last = RING_COUNT_W'(offset) + 1'b1 == ring_count;
    assign next_used = used && !last;
    assign behind_tail = ring_count - RING_COUNT_W'(offset);
    assign closed_ago = open_id - entry_tag[slot];
    assign sample = entry_kind[slot] == PC_KIND_SAMPLE;
    assign weight = entry_weight(entry_kind[slot], entry_pos[slot]);
    assign length = closed_length[entry_tag[slot]];
    assign flight_index = FLIGHT_INDEX_W'(TAG_W'(flight_count) - closed_ago);
    assign block_end = !next_used || entry_kind[NEXT] != PC_KIND_SAMPLE
        || entry_tag[NEXT] != entry_tag[slot];
    assign block_rest = (PC_BLOCK_LEN_W + 1)'(length) - (PC_BLOCK_LEN_W + 1)'(entry_pos[slot])
        + (PC_BLOCK_LEN_W + 1)'(length != PC_BLOCK_LEN_W'(PC_BLOCK_LEN));

    slot_sample_flag :
    assert property (@(posedge clk) disable iff (checks_off)
        used |-> ring_sample_flags[slot] == sample);

    // Count three entries for every block closed from here to the tail, less the weights of
    // this entry and the tail. At the head this bounds the blocks in the option queue.
    slot_weight :
    assert property (@(posedge clk) disable iff (checks_off)
        used |-> WEIGHT_W'(3) * WEIGHT_W'(closed_ago) + tail_weight + WEIGHT_W'(offset) + 1'b1
        <= WEIGHT_W'(ring_count) + weight);

    // Samples of the open block run to the tail
    slot_open_block :
    assert property (@(posedge clk) disable iff (checks_off)
        used && sample && closed_ago == '0
        |-> behind_tail == RING_COUNT_W'(block_fill) - RING_COUNT_W'(entry_pos[slot]));

    // Samples of a closed block end at its length
    slot_closed_block :
    assert property (@(posedge clk) disable iff (checks_off)
        used && sample && closed_ago != '0 |-> PC_BLOCK_LEN_W'(entry_pos[slot]) < length
        && block_end == (PC_BLOCK_LEN_W'(entry_pos[slot]) + 1'b1 == length));

    // Samples of a block waiting for its option have at most its age in entries behind them
    slot_in_flight :
    assert property (@(posedge clk) disable iff (checks_off)
        used && sample && closed_ago != '0 && closed_ago <= TAG_W'(flight_count)
        |-> behind_tail + 1'b1 <= block_rest + RING_COUNT_W'(flight_age[flight_index]));

    // Tail follows the open view and block
    slot_tail_sample :
    assert property (@(posedge clk) disable iff (checks_off)
        last && sample |-> view_open && ((entry_pos[slot] == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1))
        ? (open_id == entry_tag[slot] + 1'b1 && block_fill == '0)
        : (open_id == entry_tag[slot] && block_fill == entry_pos[slot] + 1'b1)));

    slot_tail_other :
    assert property (@(posedge clk) disable iff (checks_off)
        last && !sample |-> view_open == (entry_kind[slot] == PC_KIND_HEADER)
        && open_id == entry_tag[slot] && block_fill == '0 && entry_pos[slot] == '0);

    // Kinds, blocks and places follow view order
    slot_order_header :
    assert property (@(posedge clk) disable iff (checks_off)
        next_used && entry_kind[NEXT] == PC_KIND_HEADER
        |-> entry_kind[slot] == PC_KIND_TRAILER && entry_tag[NEXT] == entry_tag[slot]);

    slot_order_trailer :
    assert property (@(posedge clk) disable iff (checks_off)
        next_used && entry_kind[NEXT] == PC_KIND_TRAILER
        |-> entry_kind[slot] != PC_KIND_TRAILER
        && entry_tag[NEXT] == entry_tag[slot] + TAG_W'(sample));

    slot_order_sample :
    assert property (@(posedge clk) disable iff (checks_off)
        next_used && entry_kind[NEXT] == PC_KIND_SAMPLE |-> entry_kind[slot] != PC_KIND_TRAILER
        && entry_pos[NEXT] == (sample ? entry_pos[slot] + 1'b1 : '0)
        && entry_tag[NEXT] == entry_tag[slot]
        + TAG_W'(sample && entry_pos[slot] == PC_BLOCK_POS_W'(PC_BLOCK_LEN - 1)));
  end

endmodule
